// The ops of ith_ingest_port to its statistics keep to the assumption of the
// M06 miter
module ith_mutant_m06_port_formal
  import ith_pkg::*;
  import ith_ingest_pkg::*;
(
    input logic                   clk_i,
    input logic                   s_tvalid_i,
    input logic       [WordW-1:0] s_tdata_i,
    input logic       [      1:0] s_tuser_i,
    input ctx_state_e             ctx_state_i,
    input geom_t                  geom_i,
    input segcfg_t                segcfg_i,
    input logic       [     31:0] line_timeout_i,
    input logic                   slot_avail_i,
    input logic       [SlotW-1:0] slot_id_i,
    input logic                   slot_pair_i,
    input logic                   open_ready_i,
    input logic                   open_accepted_i,
    input logic                   close_ready_i,
    input logic                   err_ready_i,
    input logic                   head_ready_i,
    input logic                   seg_ready_i
);

  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  ith_ingest_port u_port (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_tvalid_i     (s_tvalid_i),
      .s_tready_o     (),
      .s_tdata_i      (s_tdata_i),
      .s_tuser_i      (s_tuser_i),
      .job_start_i    (1'b0),
      .close_i        (1'b0),
      .open_room_o    (),
      .ctx_state_i    (ctx_state_i),
      .geom_i         (geom_i),
      .segcfg_i       (segcfg_i),
      .line_timeout_i (line_timeout_i),
      .slot_avail_i   (slot_avail_i),
      .slot_id_i      (slot_id_i),
      .slot_pair_i    (slot_pair_i),
      .open_valid_o   (),
      .open_ready_i   (open_ready_i),
      .open_o         (),
      .open_accepted_i(open_accepted_i),
      .close_valid_o  (),
      .close_ready_i  (close_ready_i),
      .close_o        (),
      .err_valid_o    (),
      .err_ready_i    (err_ready_i),
      .err_o          (),
      .evt_o          (),
      .last_seg_num_o (),
      .head_valid_o   (),
      .head_ready_i   (head_ready_i),
      .head_o         (),
      .seg_valid_o    (),
      .seg_ready_i    (seg_ready_i),
      .seg_o          (),
      .unit_inc_o     ()
  );

  // Segment opened and no line complete yet, after the op of ctl
  function automatic logic fresh_after(input logic fresh, input stat_ctl_t ctl);
    return (ctl.seg_start || (fresh && !ctl.pre_commit)) && !ctl.line_end;
  endfunction

  // A close record with lines only after a complete line
  function automatic logic lines_complete(input logic fresh, input stat_ctl_t ctl);
    return (!(ctl.pre_close && ctl.lines != '0) || !fresh || ctl.pre_commit) &&
        (!(ctl.post_close && ctl.lines != '0) || !fresh_after(fresh, ctl));
  endfunction

  // ops to the statistics
  stat_ctl_t ctl;
  logic fresh_q;

  assign ctl = u_port.stat.ctl;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b0;
    end else begin
      fresh_q <= fresh_after(fresh_q, ctl);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (lines_complete(fresh_q, ctl));
      assert (!fresh_q || u_port.u_frame.line_q == '0);
    end
  end

endmodule
