// Band read issue of treeprep. We walk the set-up jobs in order and each job's
// bands in descending spectral index, one band burst per request, and tag every
// request with what the map stage needs of its band: the job slot, the lane,
// the band number and its spectral children. The walk runs ahead of the map
// stage by as many bursts as the read credit allows, across job boundaries.

module ith_treeprep_issue
  import ith_pkg::*;
  import ith_treeprep_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // the job slot at the issue pointer, once set up
    input  logic               job_valid_i,
    output logic               job_taken_o,
    output logic [JobPtrW-1:0] job_ptr_o,
    input  lane_job_t          job_i,
    input  job_layout_t        layout_i,

    output logic      req_valid_o,
    input  logic      req_ready_i,
    output mem_req_t  req_o,
    output band_tag_t tag_o
);

  `include "ith_assert.svh"

  localparam int unsigned BeatsPerBand = 8;

  // ---------------------------------------------------------------------------
  // Band walk
  // ---------------------------------------------------------------------------

  logic walk_active_q;
  logic [JobPtrW-1:0] walk_job_q;
  logic [BandW-1:0] walk_band_q;
  logic [LsW-1:0] walk_class_q;
  logic [BandCntW-1:0] walk_local_q;
  logic walk_step;

  typedef logic [MaxLs:0][BandCntW-1:0] class_table_t;

  function automatic band_count_t class_entry(input class_table_t entries, input int unsigned b);
    return (b <= MaxLs) ? entries[b] : '0;
  endfunction

  // the walk needs the job's geometry, slot and lane only
  logic unused_job_fields;
  assign unused_job_fields = ^{
    job_i.epoch, job_i.group, job_i.rows, job_i.bin_cap, job_i.lossless, job_i.prog, job_i.layers_m1
  };

  assign job_ptr_o = walk_job_q;
  assign job_taken_o = !walk_active_q && job_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q <= 1'b0;
      walk_job_q <= '0;
      walk_band_q <= '0;
      walk_class_q <= '0;
      walk_local_q <= '0;
    end else begin
      if (job_taken_o) begin
        walk_active_q <= 1'b1;
        walk_band_q <= job_i.nb_m1;
        walk_class_q <= job_i.ls;
        walk_local_q <= class_entry(layout_i.size, 32'(job_i.ls)) - 1'b1;
      end else if (walk_step) begin
        walk_band_q <= walk_band_q - 1'b1;
        if (walk_band_q == '0) begin
          walk_active_q <= 1'b0;
          walk_job_q <= walk_job_q + 1'b1;
        end else if (walk_local_q == '0) begin
          walk_class_q <= walk_class_q - 1'b1;
          walk_local_q <= class_entry(layout_i.size, 32'(walk_class_q - 1'b1)) - 1'b1;
        end else begin
          walk_local_q <= walk_local_q - 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Spectral children of the band at the walk
  // ---------------------------------------------------------------------------

  logic [ChildCntW-1:0] child_count;
  logic [MaxSpecChildren-1:0][BandW-1:0] child_band;

  always_comb begin
    band_count_t first_child;
    band_count_t child_size;
    child_count = '0;
    child_band  = '0;
    first_child = '0;
    child_size  = class_entry(layout_i.size, 32'(walk_class_q) + 1);
    if (walk_class_q == '0 && job_i.ls != '0) begin
      if (walk_local_q < child_size) begin
        child_count   = ChildCntW'(1);
        child_band[0] = BandW'(class_entry(layout_i.base, 1) + walk_local_q);
      end
    end else if (walk_class_q != '0 && walk_class_q < job_i.ls) begin
      first_child   = class_entry(layout_i.base, 32'(walk_class_q) + 1) + (walk_local_q << 1);
      child_band[0] = BandW'(first_child);
      child_band[1] = BandW'(first_child + 1'b1);
      child_band[2] = BandW'(first_child + BandCntW'(2));
      child_count   = ((walk_local_q << 1) + 1'b1 < child_size) ? ChildCntW'(2) : ChildCntW'(1);
      // an odd child band has one child more under the last parent
      if (walk_local_q == class_entry(layout_i.size, 32'(walk_class_q)) - 1'b1 &&
          child_size == (class_entry(layout_i.size, 32'(walk_class_q)) << 1) + 1'b1) begin
        child_count = ChildCntW'(3);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Request register
  // ---------------------------------------------------------------------------

  logic req_valid_q;
  mem_req_t req_q;
  band_tag_t tag_q;

  assign walk_step = walk_active_q && (!req_valid_q || req_ready_i);
  assign req_valid_o = req_valid_q;
  assign req_o = req_q;
  assign tag_o = tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (walk_step) begin
      req_valid_q <= 1'b1;
    end else if (req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_step) begin
      req_q.ctx <= job_i.ctx;
      req_q.store <= STORE_COEF;
      req_q.slot <= job_i.slot;
      req_q.offset <= {layout_i.offset[OffsetW-1:8] + (OffsetW - 8)'(walk_band_q), 8'h00};
      req_q.beats_m1 <= BeatsW'(BeatsPerBand - 1);
      tag_q.job <= walk_job_q;
      tag_q.lane <= job_i.lane;
      tag_q.filter <= job_i.filter;
      tag_q.lxy <= job_i.lxy;
      tag_q.band <= walk_band_q;
      tag_q.child_count <= child_count;
      tag_q.child_band <= child_band;
    end
  end

  `ITH_ASSERT(offset_on_band_bursts, job_taken_o |-> layout_i.offset[7:0] == '0)
  `ITH_ASSERT(walk_stays_in_class, walk_active_q |-> walk_class_q <= job_i.ls)
  `ITH_ASSERT(request_held, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o))

endmodule
