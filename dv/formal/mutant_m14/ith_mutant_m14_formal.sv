// Miter of ith_treeprep against its copy with fault M14
module ith_mutant_m14_formal
  import ith_pkg::*;
(
    input logic                                       clk_i,
    input logic                                       job_valid_i,
    input lane_job_t                                  job_i,
    input logic                                       rd_req_ready_i,
    input logic                                       rd_data_valid_i,
    input mem_rdata_t                                 rd_data_i,
    input logic                                       bank_ready_ready_i,
    input logic       [NumLanes-1:0]                  bank_free_i,
    // read data of the band table and beat FIFO RAMs, each cut to its width
    input logic       [         1:0][64*2*NbitsW-1:0] ram_word
);

  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  logic orig_job_ready, mut_job_ready;
  logic orig_rd_req_valid, mut_rd_req_valid;
  mem_req_t orig_rd_req, mut_rd_req;
  logic [1:0] orig_node_valid, mut_node_valid;
  node_t [1:0] orig_node, mut_node;
  logic [LaneW-1:0] orig_node_lane, mut_node_lane;
  logic orig_bank_ready_valid, mut_bank_ready_valid;
  bank_ready_t orig_bank_ready, mut_bank_ready;

  ith_treeprep u_orig (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_valid_i       (job_valid_i),
      .job_ready_o       (orig_job_ready),
      .job_i             (job_i),
      .rd_req_valid_o    (orig_rd_req_valid),
      .rd_req_ready_i    (rd_req_ready_i),
      .rd_req_o          (orig_rd_req),
      .rd_data_valid_i   (rd_data_valid_i),
      .rd_data_i         (rd_data_i),
      .node_valid_o      (orig_node_valid),
      .node_o            (orig_node),
      .node_lane_o       (orig_node_lane),
      .bank_ready_valid_o(orig_bank_ready_valid),
      .bank_ready_ready_i(bank_ready_ready_i),
      .bank_ready_o      (orig_bank_ready),
      .bank_free_i       (bank_free_i)
  );

  ith_treeprep_mutant u_mut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_valid_i       (job_valid_i),
      .job_ready_o       (mut_job_ready),
      .job_i             (job_i),
      .rd_req_valid_o    (mut_rd_req_valid),
      .rd_req_ready_i    (rd_req_ready_i),
      .rd_req_o          (mut_rd_req),
      .rd_data_valid_i   (rd_data_valid_i),
      .rd_data_i         (rd_data_i),
      .node_valid_o      (mut_node_valid),
      .node_o            (mut_node),
      .node_lane_o       (mut_node_lane),
      .bank_ready_valid_o(mut_bank_ready_valid),
      .bank_ready_ready_i(bank_ready_ready_i),
      .bank_ready_o      (mut_bank_ready),
      .bank_free_i       (bank_free_i)
  );

  // RAM keys
  bind u_orig.u_band_table ith_formal_ram_key #(.Key(0)) u_key ();
  bind u_orig.u_beat_fifo.u_ram ith_formal_ram_key #(.Key(1)) u_key ();
  bind u_mut.u_band_table ith_formal_ram_key #(.Key(0)) u_key ();
  bind u_mut.u_beat_fifo.u_ram ith_formal_ram_key #(.Key(1)) u_key ();

  // same reads and writes at both RAMs
  always_comb begin
    if (rst_ni) begin
      assert (u_orig.u_band_table.we_i == u_mut.u_band_table.we_i);
      assert (!u_orig.u_band_table.we_i ||
              (u_orig.u_band_table.waddr_i == u_mut.u_band_table.waddr_i &&
               u_orig.u_band_table.wdata_i == u_mut.u_band_table.wdata_i));
      assert (u_orig.u_band_table.re_i == u_mut.u_band_table.re_i);
      assert (!u_orig.u_band_table.re_i ||
              (u_orig.u_band_table.raddr_i == u_mut.u_band_table.raddr_i));
      assert (u_orig.u_beat_fifo.u_ram.we_i == u_mut.u_beat_fifo.u_ram.we_i);
      assert (!u_orig.u_beat_fifo.u_ram.we_i ||
              (u_orig.u_beat_fifo.u_ram.waddr_i == u_mut.u_beat_fifo.u_ram.waddr_i &&
               u_orig.u_beat_fifo.u_ram.wdata_i == u_mut.u_beat_fifo.u_ram.wdata_i));
      assert (u_orig.u_beat_fifo.u_ram.re_i == u_mut.u_beat_fifo.u_ram.re_i);
      assert (!u_orig.u_beat_fifo.u_ram.re_i ||
              (u_orig.u_beat_fifo.u_ram.raddr_i == u_mut.u_beat_fifo.u_ram.raddr_i));
    end
  end

  // Flops without reset power up alike in both copies.
  always_comb begin
    if (!started_q) begin
      assume (u_orig.band_buf_q == u_mut.band_buf_q);
      assume (u_orig.map_coef_q == u_mut.map_coef_q);
      assume (u_orig.half_desc_q == u_mut.half_desc_q);
      assume (u_orig.map_desc_q == u_mut.map_desc_q);
      assume (u_orig.map_grand_q == u_mut.map_grand_q);
      assume (u_orig.child_word_q == u_mut.child_word_q);
      assume (u_orig.g_out_buffer[0].buffer_q == u_mut.g_out_buffer[0].buffer_q);
      assume (u_orig.g_out_buffer[1].buffer_q == u_mut.g_out_buffer[1].buffer_q);
      assume (u_orig.u_beat_fifo.u_stage.mem_q[0] == u_mut.u_beat_fifo.u_stage.mem_q[0]);
      assume (u_orig.u_beat_fifo.u_stage.mem_q[1] == u_mut.u_beat_fifo.u_stage.mem_q[1]);
    end
  end

  // Every flop agrees, except the child bands at or past the child count,
  // which hold the fault's default.
  always_comb begin
    if (rst_ni) begin
      assert (u_orig.job_state_q == u_mut.job_state_q);
      assert (u_orig.job_q == u_mut.job_q);
      assert (u_orig.setup_step_q == u_mut.setup_step_q);
      assert (u_orig.nb_q == u_mut.nb_q);
      assert (u_orig.group_offset_q == u_mut.group_offset_q);
      assert (u_orig.product_q == u_mut.product_q);
      assert (u_orig.mult_group_q == u_mut.mult_group_q);
      assert (u_orig.mult_bands_q == u_mut.mult_bands_q);
      assert (u_orig.band_size_q == u_mut.band_size_q);
      assert (u_orig.band_base_q == u_mut.band_base_q);
      assert (u_orig.low_size_q == u_mut.low_size_q);
      assert (u_orig.base_settle_q == u_mut.base_settle_q);
      assert (u_orig.read_bands_left_q == u_mut.read_bands_left_q);
      assert (u_orig.credits_q == u_mut.credits_q);
      assert (u_orig.band_full_q == u_mut.band_full_q);
      assert (u_orig.beat_index_q == u_mut.beat_index_q);
      assert (u_orig.map_state_q == u_mut.map_state_q);
      assert (u_orig.band_q == u_mut.band_q);
      assert (u_orig.band_class_q == u_mut.band_class_q);
      assert (u_orig.band_local_q == u_mut.band_local_q);
      assert (u_orig.map_load_q == u_mut.map_load_q);
      assert (u_orig.child_count_q == u_mut.child_count_q);
      assert (u_orig.read_index_q == u_mut.read_index_q);
      assert (u_orig.recv_index_q == u_mut.recv_index_q);
      assert (u_orig.table_read_pending_q == u_mut.table_read_pending_q);
      assert (u_orig.out_full_q == u_mut.out_full_q);
      assert (u_orig.out_fill_sel_q == u_mut.out_fill_sel_q);
      assert (u_orig.out_drain_sel_q == u_mut.out_drain_sel_q);
      assert (u_orig.drain_index_q == u_mut.drain_index_q);
      assert (u_orig.bands_written_q == u_mut.bands_written_q);
      assert (u_orig.max_bits_q == u_mut.max_bits_q);
      assert (u_orig.top_q == u_mut.top_q);
      assert (u_orig.u_beat_fifo.wr_ptr_q == u_mut.u_beat_fifo.wr_ptr_q);
      assert (u_orig.u_beat_fifo.rd_ptr_q == u_mut.u_beat_fifo.rd_ptr_q);
      assert (u_orig.u_beat_fifo.ram_count_q == u_mut.u_beat_fifo.ram_count_q);
      assert (u_orig.u_beat_fifo.read_pending_q == u_mut.u_beat_fifo.read_pending_q);
      assert (u_orig.u_beat_fifo.u_stage.wr_ptr_q == u_mut.u_beat_fifo.u_stage.wr_ptr_q);
      assert (u_orig.u_beat_fifo.u_stage.rd_ptr_q == u_mut.u_beat_fifo.u_stage.rd_ptr_q);
      assert (u_orig.u_beat_fifo.u_stage.count_q == u_mut.u_beat_fifo.u_stage.count_q);
      assert (u_orig.band_buf_q == u_mut.band_buf_q);
      assert (u_orig.map_coef_q == u_mut.map_coef_q);
      assert (u_orig.half_desc_q == u_mut.half_desc_q);
      assert (u_orig.map_desc_q == u_mut.map_desc_q);
      assert (u_orig.map_grand_q == u_mut.map_grand_q);
      assert (u_orig.child_word_q == u_mut.child_word_q);
      assert (u_orig.g_out_buffer[0].buffer_q == u_mut.g_out_buffer[0].buffer_q);
      assert (u_orig.g_out_buffer[1].buffer_q == u_mut.g_out_buffer[1].buffer_q);
      assert (u_orig.u_beat_fifo.u_stage.mem_q[0] == u_mut.u_beat_fifo.u_stage.mem_q[0]);
      assert (u_orig.u_beat_fifo.u_stage.mem_q[1] == u_mut.u_beat_fifo.u_stage.mem_q[1]);
      for (int i = 0; i < 3; i++) begin
        assert (i >= int'(u_orig.child_count_q) || u_orig.child_band_q[i] == u_mut.child_band_q[i]);
      end
    end
  end

  // outputs
  always_comb begin
    if (rst_ni) begin
      assert (orig_job_ready == mut_job_ready);
      assert (orig_rd_req_valid == mut_rd_req_valid);
      assert (orig_rd_req == mut_rd_req);
      assert (orig_node_valid == mut_node_valid);
      assert (orig_node == mut_node);
      assert (orig_node_lane == mut_node_lane);
      assert (orig_bank_ready_valid == mut_bank_ready_valid);
      assert (orig_bank_ready == mut_bank_ready);
    end
  end

endmodule
