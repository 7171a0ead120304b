// RING_WRITE of the packet writer moves only forward

module ith_ring_forward_formal
  import ith_pkg::*;
#(
    parameter int unsigned NumCtx = 2
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic      [NumCtx-1:0][31:0]   ring_size_i,
    input logic      [NumCtx-1:0]         ctx_draining_i,
    input logic                           job_valid_i,
    input pack_job_t                      job_i,
    input logic                           alloc_valid_i,
    input alloc_t                         alloc_i,
    input logic      [NumCtx-1:0][31:0]   ring_read_i,
    input logic                           done_ready_i,
    input logic                           rd_req_ready_i,
    input logic                           rd_data_valid_i,
    input mem_rdata_t                     rd_data_i,
    input logic                           wr_req_ready_i,
    input logic                           wr_data_ready_i,
    input logic                           wr_done_i,
    input logic                           err_ready_i
);

  // pack's states
  localparam logic [2:0] StateSetup = 3'd1;
  localparam logic [2:0] StateSize = 3'd2;
  localparam logic [2:0] StateDecide = 3'd3;
  localparam logic [2:0] StateRoom = 3'd4;
  localparam logic [2:0] StateWrite = 3'd5;

  // bytes from one ring offset forward to another
  function automatic logic [31:0] ahead(input logic [31:0] from, input logic [31:0] to,
                                        input logic [31:0] size);
    return (to >= from) ? to - from : to + size - from;
  endfunction

  function automatic logic [31:0] wrap(input logic [31:0] offset, input logic [31:0] size);
    return (offset >= size) ? offset - size : offset;
  endfunction

  region_t [NumCtx-1:0] region;
  logic [NumCtx-1:0][31:0] ring_write;
  logic wr_req_valid;

  for (genvar c = 0; c < NumCtx; c++) begin : g_region
    always_comb begin
      region[c] = '0;
      region[c].ring_size = ring_size_i[c];
    end
  end

  ith_pack #(
      .NumCtx(NumCtx)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .region_i       (region),
      .ctx_draining_i (ctx_draining_i),
      .job_valid_i    (job_valid_i),
      .job_ready_o    (),
      .job_i          (job_i),
      .alloc_valid_i  (alloc_valid_i),
      .alloc_ready_o  (),
      .alloc_i        (alloc_i),
      .ring_read_i    (ring_read_i),
      .ring_write_o   (ring_write),
      .ring_wait_o    (),
      .done_valid_o   (),
      .done_ready_i   (done_ready_i),
      .done_o         (),
      .rd_req_valid_o (),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_req_o       (),
      .rd_data_valid_i(rd_data_valid_i),
      .rd_data_i      (rd_data_i),
      .wr_req_valid_o (wr_req_valid),
      .wr_req_ready_i (wr_req_ready_i),
      .wr_req_o       (),
      .wr_data_valid_o(),
      .wr_data_ready_i(wr_data_ready_i),
      .wr_data_o      (),
      .wr_done_i      (wr_done_i),
      .wr_err_i       (1'b0),
      .err_valid_o    (),
      .err_ready_i    (err_ready_i),
      .err_o          ()
  );

  // reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  assume property (@(posedge clk_i) rst_ni == started_q);

  // the previous cycle
  logic [NumCtx-1:0][31:0] write_prev_q;
  logic [NumCtx-1:0][31:0] read_prev_q;
  logic [31:0] bytes_prev_q;
  logic [5:0] bursts_q;

  always_ff @(posedge clk_i) begin
    write_prev_q <= ring_write;
    read_prev_q  <= ring_read_i;
    bytes_prev_q <= u_dut.write_bytes_q;
    if (!rst_ni) begin
      bursts_q <= '0;
    end else begin
      bursts_q <= bursts_q + 6'(wr_req_valid && wr_req_ready_i) - 6'(wr_done_i);
    end
  end

  // B responses only for accepted bursts
  assume property (@(posedge clk_i) !wr_done_i || bursts_q != '0);

  // Stage outputs are free. The table and portion sizes stay below 2^30,
  // far above any coded slot, so the packet length does not overflow.
  assume property (@(posedge clk_i) u_dut.table_bits < 32'h4000_0000);
  assume property (@(posedge clk_i) u_dut.portion_bytes < 32'h4000_0000);

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    // Rings of 512 bytes to 4 KiB in steps of 256, fixed. Software moves
    // RING_READ forward in 32-byte steps, never past RING_WRITE.
    assume property (@(posedge clk_i) ring_size_i[c][7:0] == '0 && ring_size_i[c] >= 32'd512 &&
                     ring_size_i[c] <= 32'd4096);
    assume property (@(posedge clk_i) !started_q || ring_size_i[c] == $past(ring_size_i[c]));
    assume property (@(posedge clk_i) started_q || ring_read_i[c] == '0);
    assume property (@(posedge clk_i) !started_q ||
                     (ring_read_i[c][4:0] == '0 && ring_read_i[c] < ring_size_i[c] &&
                      ahead(read_prev_q[c], ring_read_i[c], ring_size_i[c]) <=
                      ahead(read_prev_q[c], write_prev_q[c], ring_size_i[c])));

    // RING_WRITE stays aligned inside the ring
    write_in_ring :
    assert property (@(posedge clk_i) !rst_ni ||
                     (ring_write[c] < ring_size_i[c] && ring_write[c][4:0] == '0));

    // It moves only by a padded packet, at most RING_SIZE - 32 bytes, modulo
    // the ring, and never past RING_READ.
    write_moves_by_packet :
    assert property (@(posedge clk_i) !rst_ni || ring_write[c] == write_prev_q[c] ||
                     ring_write[c] == wrap(write_prev_q[c] + bytes_prev_q, ring_size_i[c]));
    write_step_bounded :
    assert property (@(posedge clk_i) !rst_ni || ring_write[c] == write_prev_q[c] ||
                     (bytes_prev_q[4:0] == '0 && bytes_prev_q <= ring_size_i[c] - 32'd32));
    write_behind_read :
    assert property (@(posedge clk_i) !rst_ni || ring_write[c] == write_prev_q[c] ||
                     ahead(read_prev_q[c], write_prev_q[c], ring_size_i[c]) + bytes_prev_q <=
                     ring_size_i[c] - 32'd32);
  end

  // Invariants that make the properties inductive: the packet being written,
  // the room check, and the ring writer's offset against the packet start.
  logic [31:0] size, start, beats, done_bytes, offset, in_use, diff_in_use;
  logic in_room, in_write;

  always_comb begin
    in_room = (u_dut.state_q == StateRoom);
    in_write = (u_dut.state_q == StateWrite);
    size = ring_size_i[u_dut.ctx_q];
    start = ring_write[u_dut.ctx_q];
    beats = u_dut.write_bytes_q >> 5;
    done_bytes = (beats - u_dut.u_ring.remain_q) << 5;
    offset = (u_dut.u_ring.offset_q == size) ? '0 : u_dut.u_ring.offset_q;
    in_use = ahead(ring_read_i[u_dut.ctx_q], start, size);
    diff_in_use = u_dut.ring_diff_q[32] ? 32'(u_dut.ring_diff_q) + size : 32'(u_dut.ring_diff_q);
  end

  // The room check runs on RING_READ of a few cycles back. Software only moves
  // it forward, so each stage of the check sees at least the bytes in use now.
  room_read_sampled :
  assert property (@(posedge clk_i) !rst_ni || !(in_room && u_dut.step_q >= 3'd1) ||
                   (u_dut.ring_read_q < size && ahead(u_dut.ring_read_q, start, size) >= in_use));
  room_diff :
  assert property (@(posedge clk_i) !rst_ni || !(in_room && u_dut.step_q >= 3'd2) ||
                   (diff_in_use < size && diff_in_use >= in_use));
  room_used :
  assert property (@(posedge clk_i) !rst_ni || !(in_room && u_dut.step_q >= 3'd3) ||
                   (u_dut.ring_used_q <= size && u_dut.ring_used_q >= in_use));
  room_free :
  assert property (@(posedge clk_i) !rst_ni || !(in_room && u_dut.step_q >= 3'd4) ||
                   u_dut.ring_free_q <= size - in_use);
  room_fits :
  assert property (@(posedge clk_i) !rst_ni || !(in_room && u_dut.step_q == 3'd5 && u_dut.fits_q) ||
                   u_dut.need_q <= size - in_use);

  job_sizes :
  assert property (@(posedge clk_i) !rst_ni || !(u_dut.state_q inside {[StateSetup:StateWrite]}) ||
                   (u_dut.ring_size_q == size && u_dut.ring_limit_q == size - 32'd32));
  steps_counted :
  assert property (@(posedge clk_i) !rst_ni || u_dut.step_q <= 3'd5 &&
                   (!(u_dut.state_q inside {StateSetup, StateSize}) || u_dut.step_q == '0));
  padded_aligned :
  assert property (@(posedge clk_i) !rst_ni || u_dut.padded_q[4:0] == '0);
  large_decided :
  assert property (@(posedge clk_i) !rst_ni || !(u_dut.state_q == StateDecide && u_dut.step_q >= 3'd5) ||
                   (u_dut.too_large_q == (u_dut.padded_q > u_dut.ring_limit_q)));
  packet_sizes :
  assert property (@(posedge clk_i) !rst_ni || !(in_room || in_write) ||
                   (u_dut.ring_size_q == size && u_dut.ring_limit_q == size - 32'd32 &&
                    u_dut.need_q == u_dut.write_bytes_q + 32'd32 &&
                    u_dut.write_bytes_q[4:0] == '0 && u_dut.write_bytes_q <= size - 32'd32));
  packet_behind_read :
  assert property (@(posedge clk_i) !rst_ni || !in_write ||
                   ahead(ring_read_i[u_dut.ctx_q], start, size) + u_dut.write_bytes_q <=
                   size - 32'd32);
  writer_busy_in_write :
  assert property (@(posedge clk_i) !rst_ni ||
                   (in_write == (u_dut.u_ring.active_q || u_dut.u_ring.finished_q)));
  writer_offset :
  assert property (@(posedge clk_i) !rst_ni || !in_write ||
                   (u_dut.u_ring.offset_q <= size && u_dut.u_ring.offset_q[4:0] == '0 &&
                    u_dut.u_ring.remain_q <= beats && ahead(start, offset, size) == done_bytes));
  writer_finished :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.u_ring.finished_q ||
                   (!u_dut.u_ring.active_q && u_dut.u_ring.remain_q == '0 &&
                    u_dut.u_ring.offset_q < size));

  // a packet reaches the ring
  packet_written :
  cover property (@(posedge clk_i) rst_ni && ring_write[0] != write_prev_q[0]);

endmodule
