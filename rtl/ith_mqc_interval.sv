// Interval and low-register stages of the arithmetic coder.
// We read the bin's context from RAM in the cycle the op arrives, then update
// A and the context in the next cycle from the state table, forwarding the
// two previous context writes and the previous A. The third stage adds Qe into
// the low 16 bits of C and shifts them; the bits that leave go to the byte
// stage, and bins that neither shift nor carry are dropped there.

module ith_mqc_interval
  import ith_pkg::*;
  import ith_mqc_pkg::*;
#(
    parameter int unsigned NumCw = MaxClasses
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     in_valid_i,
    input  mq_item_t in_i,
    output logic     out_valid_o,
    output mq_code_t out_o,
    output logic     busy_o
);

  `include "ith_assert.svh"

  localparam int unsigned NumCtxUsed = NumCw * MqCtxNum;

  // Context address
  logic [CtxAddrW-1:0] in_addr;
  assign in_addr = CtxAddrW'(in_i.cw) * CtxAddrW'(MqCtxNum) + CtxAddrW'(in_i.cx);

  logic in_start;
  assign in_start = in_valid_i && (in_i.kind == KIND_START);

  // Context store
  logic [NumCtxUsed-1:0] ctx_valid_q;
  logic wb_valid_q;
  logic [CtxAddrW-1:0] wb_addr_q;
  mq_ctx_t wb_data_q, wb2_data_q;
  mq_ctx_t ram_rdata;
  logic wb_commit;

  ith_ram_1r1w #(
      .Depth(NumCtxUsed),
      .Width($bits(mq_ctx_t))
  ) u_ctx_ram (
      .clk_i  (clk_i),
      .we_i   (wb_valid_q),
      .waddr_i(wb_addr_q[$clog2(NumCtxUsed)-1:0]),
      .wdata_i(wb_data_q),
      .re_i   (in_valid_i),
      .raddr_i(in_addr[$clog2(NumCtxUsed)-1:0]),
      .rdata_o(ram_rdata)
  );

  // Stage 1 registers
  typedef struct packed {
    mq_kind_e          kind;
    logic [ClassW-1:0] cw;
    logic              bin;
    logic [ChunkW-1:0] chunk;
  } s1_item_t;

  logic s1_valid_q;
  s1_item_t s1_q;
  logic [CtxAddrW-1:0] s1_addr_q;
  logic s1_ctx_valid_q;
  logic [QeW-1:0] s1_a_pre_q;
  logic [NumCw-1:0][QeW-1:0] a_q;

  logic [QeW-1:0] last_a_q;

  // Forwarding selects, compared one cycle ahead
  logic fwd_wb_q, fwd_wb2_q, fwd_a_q;

  // Forwarded context and A
  mq_ctx_t ctx_cur;
  logic [QeW-1:0] a_cur;

  always_comb begin
    if (fwd_wb_q) begin
      ctx_cur = wb_data_q;
    end else if (fwd_wb2_q) begin
      ctx_cur = wb2_data_q;
    end else if (s1_ctx_valid_q) begin
      ctx_cur = ram_rdata;
    end else begin
      ctx_cur = CtxInit;
    end
  end

  assign a_cur = fwd_a_q ? last_a_q : s1_a_pre_q;

  // Interval update
  mq_state_row_t row;

  ith_mqc_table u_table (
      .state_i(ctx_cur.state),
      .row_o  (row)
  );

  logic [QeW-1:0] a_minus;
  logic exchange;
  logic is_mps;
  logic [QeW-1:0] a_next;
  logic add_qe;
  logic [ShiftW-1:0] shift;
  mq_ctx_t ctx_next;

  assign a_minus  = a_cur - ctx_cur.qe;
  assign exchange = {1'b0, a_cur} < {ctx_cur.qe, 1'b0};
  assign is_mps   = (s1_q.bin == ctx_cur.mps);

  always_comb begin
    ctx_next = ctx_cur;
    if (is_mps) begin
      if (a_minus[QeW-1]) begin
        a_next = a_minus;
        add_qe = 1'b1;
        shift  = '0;
      end else begin
        a_next = exchange ? {ctx_cur.qe[QeW-2:0], 1'b0} : {a_minus[QeW-2:0], 1'b0};
        add_qe = !exchange;
        shift = ShiftW'(1);
        ctx_next.state = row.nmps;
        ctx_next.qe = row.qe_nmps;
      end
    end else begin
      if (exchange) begin
        // A - Qe is at least 0x29FF here, so one or two shifts
        a_next = a_minus[QeW-2] ? {a_minus[QeW-2:0], 1'b0} : {a_minus[QeW-3:0], 2'b0};
        add_qe = 1'b1;
        shift  = a_minus[QeW-2] ? ShiftW'(1) : ShiftW'(2);
      end else begin
        a_next = ctx_cur.qe << row.lps_shift;
        add_qe = 1'b0;
        shift  = row.lps_shift;
      end
      ctx_next.state = row.nlps;
      ctx_next.qe = row.qe_nlps;
      ctx_next.mps = ctx_cur.mps ^ row.switch_mps;
    end
  end

  logic s1_bin;
  assign s1_bin = s1_valid_q && (s1_q.kind == KIND_BIN);

  assign wb_commit = wb_valid_q && !(s1_valid_q && (s1_q.kind == KIND_START));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_q <= '0;
      s1_addr_q <= '0;
      s1_ctx_valid_q <= 1'b0;
      s1_a_pre_q <= AInit;
      a_q <= {NumCw{AInit}};
      ctx_valid_q <= '0;
      wb_valid_q <= 1'b0;
      wb_addr_q <= '0;
      wb_data_q <= CtxInit;
      wb2_data_q <= CtxInit;
      last_a_q <= AInit;
      fwd_wb_q <= 1'b0;
      fwd_wb2_q <= 1'b0;
      fwd_a_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid_i;
      if (in_valid_i) begin
        s1_q <= '{kind: in_i.kind, cw: in_i.cw, bin: in_i.bin, chunk: in_i.chunk};
        s1_addr_q <= in_addr;
        s1_ctx_valid_q <= ctx_valid_q[in_addr[$clog2(NumCtxUsed)-1:0]];
        s1_a_pre_q <= a_q[in_i.cw];
      end
      fwd_wb_q <= s1_bin && (s1_addr_q == in_addr);
      fwd_wb2_q <= wb_commit && (wb_addr_q == in_addr);
      fwd_a_q <= s1_bin && (s1_q.cw == in_i.cw);

      // context write-back, two forwarding slots
      wb_valid_q <= s1_bin;
      wb_addr_q <= s1_addr_q;
      wb_data_q <= ctx_next;
      wb2_data_q <= wb_data_q;
      if (wb_commit) begin
        ctx_valid_q[wb_addr_q[$clog2(NumCtxUsed)-1:0]] <= 1'b1;
      end

      last_a_q <= a_next;
      if (s1_bin) begin
        a_q[s1_q.cw] <= a_next;
      end

      // A START clears every codeword at once, after any older write.
      if (in_start) begin
        ctx_valid_q <= '0;
        a_q <= {NumCw{AInit}};
      end
    end
  end

  // Stage 2 registers, with the low register of the codeword read one cycle
  // ahead and the update of the op before it forwarded
  logic s2_valid_q;
  mq_ival_t s2_q;
  logic [NumCw-1:0][LowW-1:0] low_q;
  logic [LowW-1:0] low_cur_q;
  logic [LowW:0] low_sum;
  logic [LowW-1:0] low_shifted;
  logic [LowW:0] flush_top;
  logic [LowW-1:0] flush_low;
  logic s2_bin;
  logic s2_start;

  assign s2_bin   = s2_valid_q && (s2_q.kind == KIND_BIN);
  assign s2_start = s2_valid_q && (s2_q.kind == KIND_START);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_q <= '0;
      low_cur_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_q.kind  <= s1_q.kind;
        s2_q.cw    <= s1_q.cw;
        s2_q.chunk <= s1_q.chunk;
        s2_q.add   <= s1_bin && add_qe;
        s2_q.qe    <= ctx_cur.qe;
        s2_q.shift <= s1_bin ? shift : '0;
        s2_q.a     <= a_cur;
        if (s2_start) begin
          low_cur_q <= '0;
        end else if (s2_bin && (s2_q.cw == s1_q.cw)) begin
          low_cur_q <= low_shifted;
        end else begin
          low_cur_q <= low_q[s1_q.cw];
        end
      end
    end
  end

  // Low register
  assign low_sum = {1'b0, low_cur_q} + (s2_q.add ? {1'b0, s2_q.qe} : '0);
  assign low_shifted = low_sum[LowW-1:0] << s2_q.shift;

  // Flush: C | 0xFFFF, less 0x8000 when that reaches C + A. Only the low 16
  // bits change, so no carry leaves this stage.
  assign flush_top = {1'b0, low_cur_q} + {1'b0, s2_q.a};
  assign flush_low = flush_top[LowW] ? 16'hFFFF : 16'h7FFF;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q <= '0;
    end else if (s2_start) begin
      low_q <= '0;
    end else if (s2_bin) begin
      low_q[s2_q.cw] <= low_shifted;
    end
  end

  always_comb begin
    out_o = '0;
    out_o.kind = s2_q.kind;
    out_o.cw = s2_q.cw;
    out_o.chunk = s2_q.chunk;
    out_o.carry = (s2_q.kind == KIND_BIN) && low_sum[LowW];
    out_o.shift = s2_q.shift;
    out_o.bits = (s2_q.kind == KIND_FLUSH) ? flush_low : low_sum[LowW-1:0];
    out_o.low = low_cur_q;
    out_o.a = s2_q.a;
  end

  // A bin that neither shifts nor carries leaves the upper bits alone.
  assign out_valid_o = s2_valid_q &&
      !((s2_q.kind == KIND_BIN) && (s2_q.shift == '0) && !low_sum[LowW]);

  assign busy_o = s1_valid_q || s2_valid_q;

  `ITH_ASSERT_INIT(num_cw_fits, (NumCw >= 1) && (NumCw <= MaxClasses))
  `ITH_ASSERT(cx_in_range, in_valid_i && (in_i.kind == KIND_BIN) |-> in_i.cx < MqCtxW'(MqCtxNum))
  `ITH_ASSERT(cw_in_range, in_valid_i |-> 32'(in_i.cw) < NumCw)
  `ITH_ASSERT(state_in_range, s1_bin |-> ctx_cur.state < 47)
  `ITH_ASSERT(qe_matches_state, s1_bin |-> ctx_cur.qe == row.qe)
  `ITH_ASSERT(a_normalized, s1_bin |-> a_cur[QeW-1])
  `ITH_ASSERT(a_next_normalized, s1_bin |-> a_next[QeW-1])
  `ITH_ASSERT(lps_exchange_two_shifts_at_most,
              s1_bin && !is_mps && exchange |-> a_minus[QeW-2] || a_minus[QeW-3])
  `ITH_ASSERT_KNOWN(out_valid_known, out_valid_o)

endmodule
