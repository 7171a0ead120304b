// No codeword byte leaves the coder in its flush-done cycle
module ith_flush_byte_formal
  import ith_pkg::*;
#(
    parameter int unsigned NumCw = MaxClasses
) (
    input logic   clk_i,
    input logic   op_valid_i,
    input mq_op_t op_i,
    input logic   byte_ready_i,
    input logic   len_ready_i
);

  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  logic     op_ready;
  logic     byte_valid;
  mq_byte_t byte_out;
  logic     len_valid;
  mq_len_t  len_out;
  logic     flush_done;

  ith_mqc #(
      .NumCw(NumCw)
  ) u_mqc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .op_valid_i  (op_valid_i),
      .op_ready_o  (op_ready),
      .op_i        (op_i),
      .byte_valid_o(byte_valid),
      .byte_ready_i(byte_ready_i),
      .byte_o      (byte_out),
      .len_valid_o (len_valid),
      .len_ready_i (len_ready_i),
      .len_o       (len_out),
      .flush_done_o(flush_done)
  );

  // lane side: an op is held with its payload until taken, within the codewords
  logic op_wait_q = 1'b0;
  mq_op_t op_q;

  always_ff @(posedge clk_i) begin
    op_wait_q <= rst_ni && op_valid_i && !op_ready;
    op_q <= op_i;
  end

  always_comb begin
    if (rst_ni) begin
      if (op_wait_q) assume (op_valid_i && op_i == op_q);
      if (op_valid_i) assume (32'(op_i.cw) < NumCw);
    end
  end

  // the byte stage decodes the item in work into one kind flag
  logic [4:0] kind_flags;
  assign kind_flags = {
    u_mqc.u_byte.is_bin_q,
    u_mqc.u_byte.is_flush_q,
    u_mqc.u_byte.is_cut_q,
    u_mqc.u_byte.is_start_q,
    u_mqc.u_byte.is_end_q
  };

  always_comb begin
    if (rst_ni) begin
      no_byte_at_flush_done : assert (!(flush_done && byte_valid));
      one_item_kind : assert ((kind_flags & (kind_flags - 5'd1)) == '0);
    end
  end

endmodule
