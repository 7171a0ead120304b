// Burst builder of one lane. Beats that follow each other inside one 256-byte
// block of one coded store are collected and written as bursts of 1 to 8
// beats, each aligned to its length rounded up to a power of two. A run is
// written when it reaches the block end, when a beat arrives that does not
// continue it, or right after a group's last beat, whose burst is marked.

module ith_bpc_burst
  import ith_pkg::*;
#(
    parameter int unsigned TagW = CtxW + SlotW
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // beats
    input  logic                      beat_valid_i,
    output logic                      beat_ready_o,
    input  logic       [    TagW-1:0] beat_tag_i,
    input  logic                      beat_last_i,
    // verilator lint_off UNUSEDSIGNAL
    // beats are 32-byte aligned
    input  logic       [ OffsetW-1:0] beat_offset_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       [AxiDataW-1:0] beat_data_i,
    input  logic       [AxiStrbW-1:0] beat_strb_i,
    // bursts
    output logic                      req_valid_o,
    input  logic                      req_ready_i,
    output logic       [    TagW-1:0] req_tag_o,
    output logic                      req_last_o,
    output logic       [ OffsetW-1:0] req_offset_o,
    output logic       [  BeatsW-1:0] req_beats_m1_o,
    output logic                      data_valid_o,
    input  logic                      data_ready_i,
    output mem_wdata_t                data_o
);

  `include "ith_assert.svh"

  localparam int unsigned BlockW = OffsetW - 8;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
  } slot_t;

  typedef enum logic [1:0] {
    B_COLLECT,
    B_REQ,
    B_DATA
  } burst_state_e;

  burst_state_e state_q;
  slot_t [BurstBeats-1:0] buffer_q;
  logic [BlockW-1:0] block_q;
  logic [TagW-1:0] tag_q;
  logic closing_q;
  logic [BeatsW-1:0] first_q;
  logic [BeatsW:0] count_q;
  logic [BeatsW:0] size_q;
  logic [BeatsW-1:0] sent_q;

  // run state and what the incoming beat does to it
  logic [BeatsW-1:0] beat_pos;
  logic continues, run_full;
  assign beat_pos = beat_offset_i[7:5];
  assign continues = (count_q != '0) && (beat_offset_i[OffsetW-1:8] == block_q) &&
      (beat_tag_i == tag_q) &&
      ((BeatsW + 1)'(beat_pos) == (BeatsW + 1)'(first_q) + count_q);
  assign run_full = (count_q != '0) && ((BeatsW + 1)'(first_q) + count_q == (BeatsW + 1)'(BurstBeats));

  // largest legal burst at the head of the run
  logic [BeatsW:0] head_size;
  always_comb begin
    if (count_q >= 8 && first_q[2:0] == 3'd0) begin
      head_size = 4'd8;
    end else if (count_q >= 4 && first_q[1:0] == 2'd0) begin
      head_size = 4'd4;
    end else if (count_q >= 2 && first_q[0] == 1'b0) begin
      head_size = 4'd2;
    end else begin
      head_size = 4'd1;
    end
  end

  logic start_write;
  assign start_write = (state_q == B_COLLECT) && (count_q != '0) &&
      (run_full || closing_q || (beat_valid_i && !continues));
  assign beat_ready_o = (state_q == B_COLLECT) && !run_full && !closing_q &&
      (count_q == '0 || continues);

  logic data_fire, last_beat;
  assign data_fire = data_valid_o && data_ready_i;
  assign last_beat = ((BeatsW + 1)'(sent_q) + 1'b1 == size_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= B_COLLECT;
      buffer_q  <= '0;
      block_q   <= '0;
      tag_q     <= '0;
      closing_q <= 1'b0;
      first_q   <= '0;
      count_q   <= '0;
      size_q    <= '0;
      sent_q    <= '0;
    end else begin
      unique case (state_q)
        B_COLLECT: begin
          if (beat_valid_i && beat_ready_o) begin
            buffer_q[beat_pos] <= '{data: beat_data_i, strb: beat_strb_i};
            if (count_q == '0) begin
              block_q <= beat_offset_i[OffsetW-1:8];
              tag_q   <= beat_tag_i;
              first_q <= beat_pos;
            end
            count_q   <= count_q + 1'b1;
            closing_q <= beat_last_i;
          end else if (start_write) begin
            size_q  <= head_size;
            sent_q  <= '0;
            state_q <= B_REQ;
          end
        end
        B_REQ: begin
          if (req_ready_i) begin
            state_q <= B_DATA;
            if (req_last_o) closing_q <= 1'b0;
          end
        end
        B_DATA: begin
          if (data_fire) begin
            sent_q <= sent_q + 1'b1;
            if (last_beat) begin
              first_q <= first_q + BeatsW'(size_q);
              count_q <= count_q - size_q;
              state_q <= B_COLLECT;
            end
          end
        end
        default: state_q <= B_COLLECT;
      endcase
    end
  end

  assign req_valid_o = (state_q == B_REQ);
  assign req_tag_o = tag_q;
  assign req_last_o = closing_q && (size_q == count_q);
  assign req_offset_o = {block_q, first_q, 5'd0};
  assign req_beats_m1_o = BeatsW'(size_q - 1'b1);
  assign data_valid_o = (state_q == B_DATA);
  assign data_o.data = buffer_q[first_q+sent_q].data;
  assign data_o.strb = buffer_q[first_q+sent_q].strb;
  assign data_o.last = last_beat;

  `ITH_ASSERT(beat_aligned, beat_valid_i |-> beat_offset_i[4:0] == '0)
  `ITH_ASSERT(run_in_block, count_q <= (BeatsW + 1)'(BurstBeats))
  `ITH_ASSERT(burst_aligned, req_valid_o |-> (first_q & BeatsW'(size_q - 1'b1)) == '0)
  `ITH_ASSERT(burst_in_run, req_valid_o |-> size_q <= count_q && size_q != '0)
  `ITH_ASSERT(beat_has_bytes, data_valid_o |-> data_o.strb != '0)
  `ITH_ASSERT(closing_has_run, closing_q |-> count_q != '0)
  `ITH_ASSERT_HANDSHAKE(req_out, req_valid_o, req_ready_i, {req_tag_o, req_last_o, req_offset_o,
                                                            req_beats_m1_o})
  `ITH_ASSERT_HANDSHAKE(data_out, data_valid_o, data_ready_i, data_o)

endmodule
