// Probability state table of the arithmetic coder, with the Qe of both
// successor states

module ith_mqc_table
  import ith_mqc_pkg::*;
(
    input  logic          [StateW-1:0] state_i,
    output mq_state_row_t              row_o
);

  mq_state_row_t entry;

  always_comb begin
    unique case (state_i)
      6'd0:
      entry = '{
          qe: 16'h5601,
          nmps: 6'd1,
          nlps: 6'd1,
          qe_nmps: 16'h3401,
          qe_nlps: 16'h3401,
          switch_mps: 1'b1,
          lps_shift: 4'd1
      };
      6'd1:
      entry = '{
          qe: 16'h3401,
          nmps: 6'd2,
          nlps: 6'd6,
          qe_nmps: 16'h1801,
          qe_nlps: 16'h5601,
          switch_mps: 1'b0,
          lps_shift: 4'd2
      };
      6'd2:
      entry = '{
          qe: 16'h1801,
          nmps: 6'd3,
          nlps: 6'd9,
          qe_nmps: 16'h0AC1,
          qe_nlps: 16'h3801,
          switch_mps: 1'b0,
          lps_shift: 4'd3
      };
      6'd3:
      entry = '{
          qe: 16'h0AC1,
          nmps: 6'd4,
          nlps: 6'd12,
          qe_nmps: 16'h0521,
          qe_nlps: 16'h1C01,
          switch_mps: 1'b0,
          lps_shift: 4'd4
      };
      6'd4:
      entry = '{
          qe: 16'h0521,
          nmps: 6'd5,
          nlps: 6'd29,
          qe_nmps: 16'h0221,
          qe_nlps: 16'h1101,
          switch_mps: 1'b0,
          lps_shift: 4'd5
      };
      6'd5:
      entry = '{
          qe: 16'h0221,
          nmps: 6'd38,
          nlps: 6'd33,
          qe_nmps: 16'h0111,
          qe_nlps: 16'h0521,
          switch_mps: 1'b0,
          lps_shift: 4'd6
      };
      6'd6:
      entry = '{
          qe: 16'h5601,
          nmps: 6'd7,
          nlps: 6'd6,
          qe_nmps: 16'h5401,
          qe_nlps: 16'h5601,
          switch_mps: 1'b1,
          lps_shift: 4'd1
      };
      6'd7:
      entry = '{
          qe: 16'h5401,
          nmps: 6'd8,
          nlps: 6'd14,
          qe_nmps: 16'h4801,
          qe_nlps: 16'h5601,
          switch_mps: 1'b0,
          lps_shift: 4'd1
      };
      6'd8:
      entry = '{
          qe: 16'h4801,
          nmps: 6'd9,
          nlps: 6'd14,
          qe_nmps: 16'h3801,
          qe_nlps: 16'h5601,
          switch_mps: 1'b0,
          lps_shift: 4'd1
      };
      6'd9:
      entry = '{
          qe: 16'h3801,
          nmps: 6'd10,
          nlps: 6'd14,
          qe_nmps: 16'h3001,
          qe_nlps: 16'h5601,
          switch_mps: 1'b0,
          lps_shift: 4'd2
      };
      6'd10:
      entry = '{
          qe: 16'h3001,
          nmps: 6'd11,
          nlps: 6'd17,
          qe_nmps: 16'h2401,
          qe_nlps: 16'h4801,
          switch_mps: 1'b0,
          lps_shift: 4'd2
      };
      6'd11:
      entry = '{
          qe: 16'h2401,
          nmps: 6'd12,
          nlps: 6'd18,
          qe_nmps: 16'h1C01,
          qe_nlps: 16'h3801,
          switch_mps: 1'b0,
          lps_shift: 4'd2
      };
      6'd12:
      entry = '{
          qe: 16'h1C01,
          nmps: 6'd13,
          nlps: 6'd20,
          qe_nmps: 16'h1601,
          qe_nlps: 16'h3001,
          switch_mps: 1'b0,
          lps_shift: 4'd3
      };
      6'd13:
      entry = '{
          qe: 16'h1601,
          nmps: 6'd29,
          nlps: 6'd21,
          qe_nmps: 16'h1101,
          qe_nlps: 16'h2801,
          switch_mps: 1'b0,
          lps_shift: 4'd3
      };
      6'd14:
      entry = '{
          qe: 16'h5601,
          nmps: 6'd15,
          nlps: 6'd14,
          qe_nmps: 16'h5401,
          qe_nlps: 16'h5601,
          switch_mps: 1'b1,
          lps_shift: 4'd1
      };
      6'd15:
      entry = '{
          qe: 16'h5401,
          nmps: 6'd16,
          nlps: 6'd14,
          qe_nmps: 16'h5101,
          qe_nlps: 16'h5601,
          switch_mps: 1'b0,
          lps_shift: 4'd1
      };
      6'd16:
      entry = '{
          qe: 16'h5101,
          nmps: 6'd17,
          nlps: 6'd15,
          qe_nmps: 16'h4801,
          qe_nlps: 16'h5401,
          switch_mps: 1'b0,
          lps_shift: 4'd1
      };
      6'd17:
      entry = '{
          qe: 16'h4801,
          nmps: 6'd18,
          nlps: 6'd16,
          qe_nmps: 16'h3801,
          qe_nlps: 16'h5101,
          switch_mps: 1'b0,
          lps_shift: 4'd1
      };
      6'd18:
      entry = '{
          qe: 16'h3801,
          nmps: 6'd19,
          nlps: 6'd17,
          qe_nmps: 16'h3401,
          qe_nlps: 16'h4801,
          switch_mps: 1'b0,
          lps_shift: 4'd2
      };
      6'd19:
      entry = '{
          qe: 16'h3401,
          nmps: 6'd20,
          nlps: 6'd18,
          qe_nmps: 16'h3001,
          qe_nlps: 16'h3801,
          switch_mps: 1'b0,
          lps_shift: 4'd2
      };
      6'd20:
      entry = '{
          qe: 16'h3001,
          nmps: 6'd21,
          nlps: 6'd19,
          qe_nmps: 16'h2801,
          qe_nlps: 16'h3401,
          switch_mps: 1'b0,
          lps_shift: 4'd2
      };
      6'd21:
      entry = '{
          qe: 16'h2801,
          nmps: 6'd22,
          nlps: 6'd19,
          qe_nmps: 16'h2401,
          qe_nlps: 16'h3401,
          switch_mps: 1'b0,
          lps_shift: 4'd2
      };
      6'd22:
      entry = '{
          qe: 16'h2401,
          nmps: 6'd23,
          nlps: 6'd20,
          qe_nmps: 16'h2201,
          qe_nlps: 16'h3001,
          switch_mps: 1'b0,
          lps_shift: 4'd2
      };
      6'd23:
      entry = '{
          qe: 16'h2201,
          nmps: 6'd24,
          nlps: 6'd21,
          qe_nmps: 16'h1C01,
          qe_nlps: 16'h2801,
          switch_mps: 1'b0,
          lps_shift: 4'd2
      };
      6'd24:
      entry = '{
          qe: 16'h1C01,
          nmps: 6'd25,
          nlps: 6'd22,
          qe_nmps: 16'h1801,
          qe_nlps: 16'h2401,
          switch_mps: 1'b0,
          lps_shift: 4'd3
      };
      6'd25:
      entry = '{
          qe: 16'h1801,
          nmps: 6'd26,
          nlps: 6'd23,
          qe_nmps: 16'h1601,
          qe_nlps: 16'h2201,
          switch_mps: 1'b0,
          lps_shift: 4'd3
      };
      6'd26:
      entry = '{
          qe: 16'h1601,
          nmps: 6'd27,
          nlps: 6'd24,
          qe_nmps: 16'h1401,
          qe_nlps: 16'h1C01,
          switch_mps: 1'b0,
          lps_shift: 4'd3
      };
      6'd27:
      entry = '{
          qe: 16'h1401,
          nmps: 6'd28,
          nlps: 6'd25,
          qe_nmps: 16'h1201,
          qe_nlps: 16'h1801,
          switch_mps: 1'b0,
          lps_shift: 4'd3
      };
      6'd28:
      entry = '{
          qe: 16'h1201,
          nmps: 6'd29,
          nlps: 6'd26,
          qe_nmps: 16'h1101,
          qe_nlps: 16'h1601,
          switch_mps: 1'b0,
          lps_shift: 4'd3
      };
      6'd29:
      entry = '{
          qe: 16'h1101,
          nmps: 6'd30,
          nlps: 6'd27,
          qe_nmps: 16'h0AC1,
          qe_nlps: 16'h1401,
          switch_mps: 1'b0,
          lps_shift: 4'd3
      };
      6'd30:
      entry = '{
          qe: 16'h0AC1,
          nmps: 6'd31,
          nlps: 6'd28,
          qe_nmps: 16'h09C1,
          qe_nlps: 16'h1201,
          switch_mps: 1'b0,
          lps_shift: 4'd4
      };
      6'd31:
      entry = '{
          qe: 16'h09C1,
          nmps: 6'd32,
          nlps: 6'd29,
          qe_nmps: 16'h08A1,
          qe_nlps: 16'h1101,
          switch_mps: 1'b0,
          lps_shift: 4'd4
      };
      6'd32:
      entry = '{
          qe: 16'h08A1,
          nmps: 6'd33,
          nlps: 6'd30,
          qe_nmps: 16'h0521,
          qe_nlps: 16'h0AC1,
          switch_mps: 1'b0,
          lps_shift: 4'd4
      };
      6'd33:
      entry = '{
          qe: 16'h0521,
          nmps: 6'd34,
          nlps: 6'd31,
          qe_nmps: 16'h0441,
          qe_nlps: 16'h09C1,
          switch_mps: 1'b0,
          lps_shift: 4'd5
      };
      6'd34:
      entry = '{
          qe: 16'h0441,
          nmps: 6'd35,
          nlps: 6'd32,
          qe_nmps: 16'h02A1,
          qe_nlps: 16'h08A1,
          switch_mps: 1'b0,
          lps_shift: 4'd5
      };
      6'd35:
      entry = '{
          qe: 16'h02A1,
          nmps: 6'd36,
          nlps: 6'd33,
          qe_nmps: 16'h0221,
          qe_nlps: 16'h0521,
          switch_mps: 1'b0,
          lps_shift: 4'd6
      };
      6'd36:
      entry = '{
          qe: 16'h0221,
          nmps: 6'd37,
          nlps: 6'd34,
          qe_nmps: 16'h0141,
          qe_nlps: 16'h0441,
          switch_mps: 1'b0,
          lps_shift: 4'd6
      };
      6'd37:
      entry = '{
          qe: 16'h0141,
          nmps: 6'd38,
          nlps: 6'd35,
          qe_nmps: 16'h0111,
          qe_nlps: 16'h02A1,
          switch_mps: 1'b0,
          lps_shift: 4'd7
      };
      6'd38:
      entry = '{
          qe: 16'h0111,
          nmps: 6'd39,
          nlps: 6'd36,
          qe_nmps: 16'h0085,
          qe_nlps: 16'h0221,
          switch_mps: 1'b0,
          lps_shift: 4'd7
      };
      6'd39:
      entry = '{
          qe: 16'h0085,
          nmps: 6'd40,
          nlps: 6'd37,
          qe_nmps: 16'h0049,
          qe_nlps: 16'h0141,
          switch_mps: 1'b0,
          lps_shift: 4'd8
      };
      6'd40:
      entry = '{
          qe: 16'h0049,
          nmps: 6'd41,
          nlps: 6'd38,
          qe_nmps: 16'h0025,
          qe_nlps: 16'h0111,
          switch_mps: 1'b0,
          lps_shift: 4'd9
      };
      6'd41:
      entry = '{
          qe: 16'h0025,
          nmps: 6'd42,
          nlps: 6'd39,
          qe_nmps: 16'h0015,
          qe_nlps: 16'h0085,
          switch_mps: 1'b0,
          lps_shift: 4'd10
      };
      6'd42:
      entry = '{
          qe: 16'h0015,
          nmps: 6'd43,
          nlps: 6'd40,
          qe_nmps: 16'h0009,
          qe_nlps: 16'h0049,
          switch_mps: 1'b0,
          lps_shift: 4'd11
      };
      6'd43:
      entry = '{
          qe: 16'h0009,
          nmps: 6'd44,
          nlps: 6'd41,
          qe_nmps: 16'h0005,
          qe_nlps: 16'h0025,
          switch_mps: 1'b0,
          lps_shift: 4'd12
      };
      6'd44:
      entry = '{
          qe: 16'h0005,
          nmps: 6'd45,
          nlps: 6'd42,
          qe_nmps: 16'h0001,
          qe_nlps: 16'h0015,
          switch_mps: 1'b0,
          lps_shift: 4'd13
      };
      6'd45:
      entry = '{
          qe: 16'h0001,
          nmps: 6'd45,
          nlps: 6'd43,
          qe_nmps: 16'h0001,
          qe_nlps: 16'h0009,
          switch_mps: 1'b0,
          lps_shift: 4'd15
      };
      6'd46:
      entry = '{
          qe: 16'h5601,
          nmps: 6'd46,
          nlps: 6'd46,
          qe_nmps: 16'h5601,
          qe_nlps: 16'h5601,
          switch_mps: 1'b0,
          lps_shift: 4'd1
      };
      default:
      entry = '{
          qe: 16'h5601,
          nmps: 6'd46,
          nlps: 6'd46,
          qe_nmps: 16'h5601,
          qe_nlps: 16'h5601,
          switch_mps: 1'b0,
          lps_shift: 4'd1
      };
    endcase
  end

  assign row_o = entry;

endmodule
