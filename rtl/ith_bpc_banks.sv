// The two node banks of a lane, each split into even and odd addresses so
// that a fill can write a pair of nodes per clock

module ith_bpc_banks
  import ith_pkg::*;
  import ith_bpc_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic       [       1:0] fill_valid_i,
    input  node_t      [       1:0] fill_i,
    input  logic                    fill_sel_i,
    input  logic                    read_i,
    input  logic                    read_sel_i,
    input  logic       [GaddrW-1:0] read_addr_i,
    output bank_word_t              rdata_o
);

  `include "ith_assert.svh"

  localparam int unsigned NumBanks = 2;

  logic read_half_q, read_bank_q;
  bank_word_t [NumBanks-1:0][1:0] rdata;

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    for (genvar h = 0; h < 2; h++) begin : gen_half
      logic fill, read;
      bank_word_t fill_word;
      assign fill = fill_valid_i[h] && (fill_sel_i == 1'(b));
      assign read = read_i && (read_sel_i == 1'(b)) && (read_addr_i[0] == 1'(h));
      assign fill_word = '{
              sign: fill_i[h].sign,
              mag: fill_i[h].mag,
              dnb: fill_i[h].dnb,
              gnb: fill_i[h].gnb
          };

      ith_ram_1p #(
          .Depth(BankHalfDepth),
          .Width($bits(bank_word_t))
      ) u_ram (
          .clk_i  (clk_i),
          .req_i  (fill || read),
          .we_i   (fill),
          .addr_i (fill ? fill_i[h].addr[GaddrW-1:1] : read_addr_i[GaddrW-1:1]),
          .wdata_i(fill_word),
          .rdata_o(rdata[b][h])
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_half_q <= 1'b0;
      read_bank_q <= 1'b0;
    end else if (read_i) begin
      read_half_q <= read_addr_i[0];
      read_bank_q <= read_sel_i;
    end
  end
  assign rdata_o = rdata[read_bank_q][read_half_q];

  `ITH_ASSERT(fill_pair_parity,
              fill_valid_i[0] && fill_valid_i[1] |-> !fill_i[0].addr[0] && fill_i[1].addr[0])
  `ITH_ASSERT(fill_not_read_bank, read_i && (fill_valid_i != '0) |-> fill_sel_i != read_sel_i)

endmodule
