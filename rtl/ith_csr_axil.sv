// AXI4-Lite front end of the register block. It holds one read and one write
// at a time, registers the address decode, and hands the register bank one
// decoded access per channel two cycles after its handshake. Reads sample the
// bank in the same cycle as a write accepted together with them is applied, so
// such a read returns the value before the write.

module ith_csr_axil
  import ith_pkg::*;
  import ith_csr_pkg::*;
#(
    parameter int unsigned NumCtx = 4,
    parameter int unsigned ReadyHold = 2,
    parameter bit Archive = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [LiteAddrW-1:0] s_axil_awaddr_i,
    input  logic [          2:0] s_axil_awprot_i,
    input  logic                 s_axil_awvalid_i,
    output logic                 s_axil_awready_o,

    input  logic [  LiteDataW-1:0] s_axil_wdata_i,
    input  logic [LiteDataW/8-1:0] s_axil_wstrb_i,
    input  logic                   s_axil_wvalid_i,
    output logic                   s_axil_wready_o,

    output logic [1:0] s_axil_bresp_o,
    output logic       s_axil_bvalid_o,
    input  logic       s_axil_bready_i,

    input  logic [LiteAddrW-1:0] s_axil_araddr_i,
    input  logic [          2:0] s_axil_arprot_i,
    input  logic                 s_axil_arvalid_i,
    output logic                 s_axil_arready_o,

    output logic [LiteDataW-1:0] s_axil_rdata_o,
    output logic [          1:0] s_axil_rresp_o,
    output logic                 s_axil_rvalid_o,
    input  logic                 s_axil_rready_i,

    output logic    wr_valid_o,
    output reg_wr_t wr_o,
    input  logic    wr_refused_i,

    output logic                     rd_valid_o,
    output reg_sel_t                 rd_sel_o,
    input  logic     [LiteDataW-1:0] rd_data_i
);

  `include "ith_assert.svh"

  localparam int unsigned BlockW = 4;

  // Ready stays low after reset release
  logic live;

  if (ReadyHold > 0) begin : g_hold
    ith_reset_sync #(
        .Stages(ReadyHold)
    ) u_live (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .rst_no(live)
    );
  end else begin : g_no_hold
    // The reset here is already synchronized. Ready still comes from a flop,
    // one clock after release, because the reset net reaches every flop of
    // the unit and is too slow to feed the readies and register enables.
    logic live_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        live_q <= 1'b0;
      end else begin
        live_q <= 1'b1;
      end
    end

    assign live = live_q;
  end

  // verilator lint_off UNUSEDSIGNAL
  // address bits 1:0 are ignored, every access is a whole word
  function automatic reg_sel_t decode(input logic [LiteAddrW-1:0] addr);
    // verilator lint_on UNUSEDSIGNAL
    logic [BlockW-1:0] block;
    decode = '0;
    block = addr[8+:BlockW];
    decode.word = addr[2+:WordIdxW];
    if (addr[LiteAddrW-1:8+BlockW] == '0) begin
      if (block == '0) begin
        decode.glb = 1'b1;
      end else begin
        for (int unsigned i = 0; i < NumCtx; i++) begin
          if (block == BlockW'(i + 1)) decode.ctx[i] = 1'b1;
        end
      end
    end

    // queue i at 0x1000 + 0x40 i, twelve words each
    if (Archive && (addr[LiteAddrW-1:QueueBlockLsb] == 4'd1) && (addr[11:9] == '0)) begin
      decode.word = {2'b0, addr[5:2]};
      for (int unsigned i = 0; i < NumCtx; i++) begin
        if (addr[8:6] == 3'(i)) decode.job_queue[i] = 1'b1;
      end
    end
  endfunction

  function automatic logic [LiteDataW-1:0] strb_mask(input logic [LiteDataW/8-1:0] strb);
    for (int unsigned b = 0; b < LiteDataW / 8; b++) begin
      strb_mask[8*b+:8] = {8{strb[b]}};
    end
  endfunction

  // Write channel
  logic aw_held_q, w_held_q;
  logic [LiteAddrW-1:0] awaddr_q;
  logic [LiteDataW-1:0] wdata_q;
  logic [LiteDataW/8-1:0] wstrb_q;
  logic wr_stage_q;
  reg_wr_t wr_q;
  logic bvalid_q;
  logic [1:0] bresp_q;
  logic wr_busy;
  logic aw_fire, w_fire, b_fire, wr_start;

  assign wr_busy = wr_stage_q || bvalid_q;
  assign s_axil_awready_o = live && !aw_held_q && !wr_busy;
  assign s_axil_wready_o = live && !w_held_q && !wr_busy;
  assign aw_fire = s_axil_awvalid_i && s_axil_awready_o;
  assign w_fire = s_axil_wvalid_i && s_axil_wready_o;
  assign b_fire = bvalid_q && s_axil_bready_i;
  assign wr_start = aw_held_q && w_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      w_held_q <= 1'b0;
      awaddr_q <= '0;
      wdata_q <= '0;
      wstrb_q <= '0;
      wr_stage_q <= 1'b0;
      wr_q <= '0;
      bvalid_q <= 1'b0;
      bresp_q <= AxiRespOkay;
    end else begin
      if (aw_fire) begin
        aw_held_q <= 1'b1;
        awaddr_q  <= s_axil_awaddr_i;
      end else if (wr_start) begin
        aw_held_q <= 1'b0;
      end

      if (w_fire) begin
        w_held_q <= 1'b1;
        wdata_q  <= s_axil_wdata_i;
        wstrb_q  <= s_axil_wstrb_i;
      end else if (wr_start) begin
        w_held_q <= 1'b0;
      end

      wr_stage_q <= wr_start;
      if (wr_start) begin
        wr_q.sel  <= decode(awaddr_q);
        wr_q.data <= wdata_q;
        wr_q.mask <= strb_mask(wstrb_q);
      end

      if (wr_stage_q) begin
        bvalid_q <= 1'b1;
        bresp_q  <= wr_refused_i ? AxiRespSlvErr : AxiRespOkay;
      end else if (b_fire) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  assign wr_valid_o = wr_stage_q;
  assign wr_o = wr_q;
  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o = bresp_q;

  // Read channel
  logic ar_held_q;
  logic [LiteAddrW-1:0] araddr_q;
  logic rd_stage_q;
  reg_sel_t rd_sel_q;
  logic rvalid_q;
  logic [LiteDataW-1:0] rdata_q;
  logic ar_fire, r_fire;

  assign s_axil_arready_o = live && !ar_held_q && !rd_stage_q && !rvalid_q;
  assign ar_fire = s_axil_arvalid_i && s_axil_arready_o;
  assign r_fire = rvalid_q && s_axil_rready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_held_q <= 1'b0;
      araddr_q <= '0;
      rd_stage_q <= 1'b0;
      rd_sel_q <= '0;
      rvalid_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      if (ar_fire) begin
        ar_held_q <= 1'b1;
        araddr_q  <= s_axil_araddr_i;
      end else begin
        ar_held_q <= 1'b0;
      end

      rd_stage_q <= ar_held_q;
      if (ar_held_q) rd_sel_q <= decode(araddr_q);

      if (rd_stage_q) begin
        rvalid_q <= 1'b1;
        rdata_q  <= rd_data_i;
      end else if (r_fire) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  assign rd_valid_o = rd_stage_q;
  assign rd_sel_o = rd_sel_q;
  assign s_axil_rvalid_o = rvalid_q;
  assign s_axil_rdata_o = rdata_q;
  assign s_axil_rresp_o = AxiRespOkay;

  // Protection bits carry no meaning here
  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot_i, s_axil_arprot_i};

  // Master side of the handshakes
  `ITH_ASSERT_HANDSHAKE(aw_handshake, s_axil_awvalid_i, s_axil_awready_o, s_axil_awaddr_i)
  `ITH_ASSERT_HANDSHAKE(w_handshake, s_axil_wvalid_i, s_axil_wready_o, {s_axil_wdata_i,
                                                                        s_axil_wstrb_i})
  `ITH_ASSERT_HANDSHAKE(ar_handshake, s_axil_arvalid_i, s_axil_arready_o, s_axil_araddr_i)

  // Slave side
  `ITH_ASSERT_HANDSHAKE(b_handshake, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o)
  `ITH_ASSERT_HANDSHAKE(r_handshake, s_axil_rvalid_o, s_axil_rready_i, s_axil_rdata_o)
  `ITH_ASSERT(not_ready_in_reset_window,
              !live |-> !s_axil_awready_o && !s_axil_wready_o && !s_axil_arready_o)
  `ITH_ASSERT(one_write_at_a_time, wr_busy |-> !s_axil_awready_o && !s_axil_wready_o)
  `ITH_ASSERT(one_read_at_a_time, (ar_held_q || rd_stage_q || rvalid_q) |-> !s_axil_arready_o)
  `ITH_ASSERT(write_pipe_single, wr_stage_q |-> !bvalid_q && !aw_held_q && !w_held_q)
  `ITH_ASSERT(read_pipe_single, $onehot0({ar_held_q, rd_stage_q, rvalid_q}))
  `ITH_ASSERT_KNOWN(valid_known, {s_axil_bvalid_o, s_axil_rvalid_o, s_axil_awready_o,
                                  s_axil_wready_o, s_axil_arready_o})

endmodule
