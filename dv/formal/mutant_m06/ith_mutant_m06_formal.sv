// Miter of ith_ingest_port against its copy whose statistics carry fault M06
module ith_mutant_m06_formal
  import ith_pkg::*;
  import ith_ingest_pkg::*;
(
    input logic                                          clk_i,
    input logic                                          s_tvalid_i,
    input logic       [WordW-1:0]                        s_tdata_i,
    input logic       [      1:0]                        s_tuser_i,
    input logic                                          job_start_i,
    input logic                                          close_i,
    input ctx_state_e                                    ctx_state_i,
    input logic                                          bil_i,
    input geom_t                                         geom_i,
    input segcfg_t                                       segcfg_i,
    input logic       [     31:0]                        line_timeout_i,
    input logic                                          slot_avail_i,
    input logic       [SlotW-1:0]                        slot_id_i,
    input logic                                          slot_pair_i,
    input logic                                          open_ready_i,
    input logic                                          open_accepted_i,
    input logic                                          close_ready_i,
    input logic                                          err_ready_i,
    input logic                                          head_ready_i,
    input logic                                          seg_ready_i,
    // read data of the input FIFO RAM and the two stuck banks
    input logic       [      2:0][$bits(in_entry_t)-1:0] ram_word
);

  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  typedef struct packed {
    logic                tready;
    logic                open_room;
    logic                open_valid;
    seg_open_t           open;
    logic                close_valid;
    seg_close_t          close;
    logic                err_valid;
    err_evt_t            err;
    ingest_evt_t         evt;
    logic [23:0]         last_seg_num;
    logic                head_valid;
    in_entry_t           head;
    logic                seg_valid;
    seg_info_t           seg;
    logic [UnitIncW-1:0] unit_inc;
  } port_out_t;

  port_out_t orig, mut;

  ith_ingest_port u_orig (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_tvalid_i     (s_tvalid_i),
      .s_tready_o     (orig.tready),
      .s_tdata_i      (s_tdata_i),
      .s_tuser_i      (s_tuser_i),
      .job_start_i    (job_start_i),
      .close_i        (close_i),
      .open_room_o    (orig.open_room),
      .ctx_state_i    (ctx_state_i),
      .bil_i          (bil_i),
      .geom_i         (geom_i),
      .segcfg_i       (segcfg_i),
      .line_timeout_i (line_timeout_i),
      .slot_avail_i   (slot_avail_i),
      .slot_id_i      (slot_id_i),
      .slot_pair_i    (slot_pair_i),
      .open_valid_o   (orig.open_valid),
      .open_ready_i   (open_ready_i),
      .open_o         (orig.open),
      .open_accepted_i(open_accepted_i),
      .close_valid_o  (orig.close_valid),
      .close_ready_i  (close_ready_i),
      .close_o        (orig.close),
      .err_valid_o    (orig.err_valid),
      .err_ready_i    (err_ready_i),
      .err_o          (orig.err),
      .evt_o          (orig.evt),
      .last_seg_num_o (orig.last_seg_num),
      .head_valid_o   (orig.head_valid),
      .head_ready_i   (head_ready_i),
      .head_o         (orig.head),
      .seg_valid_o    (orig.seg_valid),
      .seg_ready_i    (seg_ready_i),
      .seg_o          (orig.seg),
      .unit_inc_o     (orig.unit_inc)
  );

  ith_ingest_port_mutant u_mut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_tvalid_i     (s_tvalid_i),
      .s_tready_o     (mut.tready),
      .s_tdata_i      (s_tdata_i),
      .s_tuser_i      (s_tuser_i),
      .job_start_i    (job_start_i),
      .close_i        (close_i),
      .open_room_o    (mut.open_room),
      .ctx_state_i    (ctx_state_i),
      .bil_i          (bil_i),
      .geom_i         (geom_i),
      .segcfg_i       (segcfg_i),
      .line_timeout_i (line_timeout_i),
      .slot_avail_i   (slot_avail_i),
      .slot_id_i      (slot_id_i),
      .slot_pair_i    (slot_pair_i),
      .open_valid_o   (mut.open_valid),
      .open_ready_i   (open_ready_i),
      .open_o         (mut.open),
      .open_accepted_i(open_accepted_i),
      .close_valid_o  (mut.close_valid),
      .close_ready_i  (close_ready_i),
      .close_o        (mut.close),
      .err_valid_o    (mut.err_valid),
      .err_ready_i    (err_ready_i),
      .err_o          (mut.err),
      .evt_o          (mut.evt),
      .last_seg_num_o (mut.last_seg_num),
      .head_valid_o   (mut.head_valid),
      .head_ready_i   (head_ready_i),
      .head_o         (mut.head),
      .seg_valid_o    (mut.seg_valid),
      .seg_ready_i    (seg_ready_i),
      .seg_o          (mut.seg),
      .unit_inc_o     (mut.unit_inc)
  );

  // RAM keys
  bind u_orig.u_in_fifo.u_ram ith_formal_ram_key #(.Key(0)) u_key ();
  bind u_orig.u_stats.g_bank[0].u_ram ith_formal_ram_key #(.Key(1)) u_key ();
  bind u_orig.u_stats.g_bank[1].u_ram ith_formal_ram_key #(.Key(2)) u_key ();
  bind u_mut.u_in_fifo.u_ram ith_formal_ram_key #(.Key(0)) u_key ();
  bind u_mut.u_stats.g_bank[0].u_ram ith_formal_ram_key #(.Key(1)) u_key ();
  bind u_mut.u_stats.g_bank[1].u_ram ith_formal_ram_key #(.Key(2)) u_key ();

  // Flops without reset power up alike in both copies.
  always_comb begin
    if (!started_q) begin
      assume (u_orig.data_q == u_mut.data_q);
      assume (u_orig.fifo_wdata_q == u_mut.fifo_wdata_q);
      assume (u_orig.u_in_fifo.u_stage.mem_q == u_mut.u_in_fifo.u_stage.mem_q);
      assume (u_orig.u_seg_fifo.mem_q == u_mut.u_seg_fifo.mem_q);
      assume (u_orig.u_open_fifo.mem_q == u_mut.u_open_fifo.mem_q);
      assume (u_orig.u_errq.mem_q == u_mut.u_errq.mem_q);
      assume (u_orig.u_close_fifo.mem_q == u_mut.u_close_fifo.mem_q);
    end
  end

  // Segment opened and no line complete yet, after the op of ctl
  function automatic logic fresh_after(input logic fresh, input stat_ctl_t ctl);
    return (ctl.seg_start || (fresh && !ctl.pre_commit)) && !ctl.line_end;
  endfunction

  // A close record with lines only after a complete line
  function automatic logic lines_complete(input logic fresh, input stat_ctl_t ctl);
    return (!(ctl.pre_close && ctl.lines != '0) || !fresh || ctl.pre_commit) &&
        (!(ctl.post_close && ctl.lines != '0) || !fresh_after(fresh, ctl));
  endfunction

  // The port keeps to it, on the op it sends and through the statistics
  // pipeline, where the op reaches the counts three clocks later.
  stat_ctl_t ctl;
  logic fresh_in_q, fresh_q;
  logic fresh3, fresh2;

  assign ctl = u_orig.stat.ctl;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_in_q <= 1'b0;
      fresh_q <= 1'b0;
    end else begin
      fresh_in_q <= fresh_after(fresh_in_q, ctl);
      fresh_q <= fresh_after(fresh_q, u_orig.u_stats.ctl4_q);
    end
  end

  assign fresh3 = fresh_after(fresh_q, u_orig.u_stats.ctl4_q);
  assign fresh2 = fresh_after(fresh3, u_orig.u_stats.ctl3_q);

  always_comb begin
    if (rst_ni) begin
      assert (lines_complete(fresh_in_q, ctl));
      assert (!fresh_in_q || u_orig.u_frame.line_q == '0);
      assert (lines_complete(fresh_q, u_orig.u_stats.ctl4_q));
      assert (lines_complete(fresh3, u_orig.u_stats.ctl3_q));
      assert (lines_complete(fresh2, u_orig.u_stats.op2_q.ctl));
      assert (fresh_in_q == fresh_after(fresh2, u_orig.u_stats.op2_q.ctl));
    end
  end

  // Every flop of the framing agrees.
  always_comb begin
    if (rst_ni) begin
      assert (u_orig.g_hold.hold_q == u_mut.g_hold.hold_q);
      assert (u_orig.ready_q == u_mut.ready_q);
      assert (u_orig.beat_q == u_mut.beat_q);
      assert (u_orig.close_q == u_mut.close_q);
      assert (u_orig.job_start_q == u_mut.job_start_q);
      assert (u_orig.u_frame.can_open_q == u_mut.u_frame.can_open_q);
      assert (u_orig.slot_avail_q == u_mut.slot_avail_q);
      assert (u_orig.slot_id_q == u_mut.slot_id_q);
      assert (u_orig.slot_pair_q == u_mut.slot_pair_q);
      assert (u_orig.data_q == u_mut.data_q);
      assert (u_orig.user_q == u_mut.user_q);
      assert (u_orig.state_q == u_mut.state_q);
      assert (u_orig.timeout_q == u_mut.timeout_q);
      assert (u_orig.w8_m1_q == u_mut.w8_m1_q);
      assert (u_orig.nb_m1_q == u_mut.nb_m1_q);
      assert (u_orig.cfg_q == u_mut.cfg_q);
      assert (u_orig.u_frame.open_q == u_mut.u_frame.open_q);
      assert (u_orig.u_frame.skip_q == u_mut.u_frame.skip_q);
      assert (u_orig.u_frame.cut_q == u_mut.u_frame.cut_q);
      assert (u_orig.u_frame.short_q == u_mut.u_frame.short_q);
      assert (u_orig.u_frame.col_q == u_mut.u_frame.col_q);
      assert (u_orig.u_frame.band_q == u_mut.u_frame.band_q);
      assert (u_orig.u_frame.line_q == u_mut.u_frame.line_q);
      assert (u_orig.u_frame.slot_q == u_mut.u_frame.slot_q);
      assert (u_orig.u_frame.seg_count_q == u_mut.u_frame.seg_count_q);
      assert (u_orig.u_frame.open_num_q == u_mut.u_frame.open_num_q);
      assert (u_orig.u_frame.sat_level_q == u_mut.u_frame.sat_level_q);
      assert (u_orig.u_frame.stuck_band_q == u_mut.u_frame.stuck_band_q);
      assert (u_orig.u_frame.ref_limit_q == u_mut.u_frame.ref_limit_q);
      assert (u_orig.u_frame.quiet_q == u_mut.u_frame.quiet_q);
      assert (u_orig.u_frame.expired_q == u_mut.u_frame.expired_q);
      assert (u_orig.u_frame.pending_q == u_mut.u_frame.pending_q);
      assert (u_orig.u_frame.accepted_q == u_mut.u_frame.accepted_q);
      assert (u_orig.u_frame.owed_q == u_mut.u_frame.owed_q);
      assert (u_orig.u_frame.room_q == u_mut.u_frame.room_q);
      assert (u_orig.fifo_push_q == u_mut.fifo_push_q);
      assert (u_orig.fifo_wdata_q == u_mut.fifo_wdata_q);
      assert (u_orig.unit_inc_q == u_mut.unit_inc_q);
      assert (u_orig.unit_inc_o == u_mut.unit_inc_o);
      assert (u_orig.evt_o == u_mut.evt_o);
      assert (u_orig.last_seg_num_o == u_mut.last_seg_num_o);
      assert (u_orig.err_a_valid_q == u_mut.err_a_valid_q);
      assert (u_orig.err_b_valid_q == u_mut.err_b_valid_q);
      assert (u_orig.err_a_q == u_mut.err_a_q);
      assert (u_orig.err_b_q == u_mut.err_b_q);
      assert (u_orig.opened_q == u_mut.opened_q);
    end
  end

  // Every flop of the queues agrees.
  always_comb begin
    if (rst_ni) begin
      assert (u_orig.u_in_fifo.wr_ptr_q == u_mut.u_in_fifo.wr_ptr_q);
      assert (u_orig.u_in_fifo.rd_ptr_q == u_mut.u_in_fifo.rd_ptr_q);
      assert (u_orig.u_in_fifo.ram_count_q == u_mut.u_in_fifo.ram_count_q);
      assert (u_orig.u_in_fifo.read_pending_q == u_mut.u_in_fifo.read_pending_q);
      assert (u_orig.u_in_fifo.u_stage.wr_ptr_q == u_mut.u_in_fifo.u_stage.wr_ptr_q);
      assert (u_orig.u_in_fifo.u_stage.rd_ptr_q == u_mut.u_in_fifo.u_stage.rd_ptr_q);
      assert (u_orig.u_in_fifo.u_stage.count_q == u_mut.u_in_fifo.u_stage.count_q);
      assert (u_orig.u_in_fifo.u_stage.mem_q == u_mut.u_in_fifo.u_stage.mem_q);
      assert (u_orig.u_seg_fifo.wr_ptr_q == u_mut.u_seg_fifo.wr_ptr_q);
      assert (u_orig.u_seg_fifo.rd_ptr_q == u_mut.u_seg_fifo.rd_ptr_q);
      assert (u_orig.u_seg_fifo.count_q == u_mut.u_seg_fifo.count_q);
      assert (u_orig.u_seg_fifo.mem_q == u_mut.u_seg_fifo.mem_q);
      assert (u_orig.u_open_fifo.wr_ptr_q == u_mut.u_open_fifo.wr_ptr_q);
      assert (u_orig.u_open_fifo.rd_ptr_q == u_mut.u_open_fifo.rd_ptr_q);
      assert (u_orig.u_open_fifo.count_q == u_mut.u_open_fifo.count_q);
      assert (u_orig.u_open_fifo.mem_q == u_mut.u_open_fifo.mem_q);
      assert (u_orig.u_errq.wr_q == u_mut.u_errq.wr_q);
      assert (u_orig.u_errq.rd_q == u_mut.u_errq.rd_q);
      assert (u_orig.u_errq.count_q == u_mut.u_errq.count_q);
      assert (u_orig.u_errq.mem_q == u_mut.u_errq.mem_q);
      assert (u_orig.u_close_fifo.wr_ptr_q == u_mut.u_close_fifo.wr_ptr_q);
      assert (u_orig.u_close_fifo.rd_ptr_q == u_mut.u_close_fifo.rd_ptr_q);
      assert (u_orig.u_close_fifo.count_q == u_mut.u_close_fifo.count_q);
      assert (u_orig.u_close_fifo.mem_q == u_mut.u_close_fifo.mem_q);
    end
  end

  // Every flop of the statistics agrees, except the line count of saturated
  // samples while the segment has no complete line.
  always_comb begin
    if (rst_ni) begin
      assert (u_orig.u_stats.op2_q == u_mut.u_stats.op2_q);
      assert (u_orig.u_stats.stuck3_q == u_mut.u_stats.stuck3_q);
      assert (u_orig.u_stats.ctl3_q == u_mut.u_stats.ctl3_q);
      assert (u_orig.u_stats.ctl4_q == u_mut.u_stats.ctl4_q);
      assert (u_orig.u_stats.sat_hit3_q == u_mut.u_stats.sat_hit3_q);
      assert (u_orig.u_stats.sat_hit4_q == u_mut.u_stats.sat_hit4_q);
      assert (u_orig.u_stats.stuck_inc4_q == u_mut.u_stats.stuck_inc4_q);
      assert (u_orig.u_stats.sat_total_q == u_mut.u_stats.sat_total_q);
      assert (u_orig.u_stats.stuck_run_q == u_mut.u_stats.stuck_run_q);
      assert (u_orig.u_stats.stuck_line_q == u_mut.u_stats.stuck_line_q);
      assert (fresh_q || u_orig.u_stats.sat_line_q == u_mut.u_stats.sat_line_q);
    end
  end

  // same reads and writes at every RAM
  always_comb begin
    if (rst_ni) begin
      assert (u_orig.u_in_fifo.u_ram.we_i == u_mut.u_in_fifo.u_ram.we_i);
      assert (!u_orig.u_in_fifo.u_ram.we_i ||
              (u_orig.u_in_fifo.u_ram.waddr_i == u_mut.u_in_fifo.u_ram.waddr_i &&
               u_orig.u_in_fifo.u_ram.wdata_i == u_mut.u_in_fifo.u_ram.wdata_i));
      assert (u_orig.u_in_fifo.u_ram.re_i == u_mut.u_in_fifo.u_ram.re_i);
      assert (!u_orig.u_in_fifo.u_ram.re_i ||
              u_orig.u_in_fifo.u_ram.raddr_i == u_mut.u_in_fifo.u_ram.raddr_i);
      assert (u_orig.u_stats.stuck3_q.addr == u_mut.u_stats.stuck3_q.addr);
      assert (u_orig.u_stats.op2_q.stuck.addr == u_mut.u_stats.op2_q.stuck.addr);
    end
  end

  // stuck banks: forwarding flops, reads and writes
  for (genvar b = 0; b < 2; b++) begin : g_bank
    always_comb begin
      if (rst_ni) begin
        assert (u_orig.u_stats.g_bank[b].forward_q == u_mut.u_stats.g_bank[b].forward_q);
        assert (u_orig.u_stats.g_bank[b].forward_addr_q == u_mut.u_stats.g_bank[b].forward_addr_q);
        assert (u_orig.u_stats.g_bank[b].forward_word_q == u_mut.u_stats.g_bank[b].forward_word_q);
        assert (u_orig.u_stats.g_bank[b].write == u_mut.u_stats.g_bank[b].write);
        assert (!u_orig.u_stats.g_bank[b].write ||
                u_orig.u_stats.g_bank[b].wdata == u_mut.u_stats.g_bank[b].wdata);
        assert (u_orig.u_stats.g_bank[b].read == u_mut.u_stats.g_bank[b].read);
      end
    end
  end

  // Every output agrees every clock, the close record included.
  always_comb begin
    if (rst_ni) begin
      assert (orig == mut);
    end
  end

endmodule
