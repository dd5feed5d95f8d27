// Cut-through ring and stream of an express receive context. Every stored
// beat goes into a 64-beat ring RAM in write order, across frame boundaries.
// A claim of the frame on show queues that frame's first slot, and the
// replay then reads the frame from beat 0 at one beat per cycle and passes
// each beat on as it is written once it has caught up. Claims that come
// while a replay runs wait their turn, so frames replay in order.

`include "bj_assert.svh"

module bj_rx_ct_ring
  import bj_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    // Beats stored by the context
    input  logic          start_i,
    input  logic [TAG_W-1:0] start_tag_i,
    input  logic          beat_i,
    input  bj_ct_beat_t   beat_data_i,
    // Claims that name this context
    input  bj_ct_replay_t replay_i,
    output bj_ct_stream_t stream_o
);

  localparam int PtrW = CT_RING_W + 1;
  localparam int PendDepth = 2;
  localparam int PendCountW = $clog2(PendDepth + 1);

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [PtrW-1:0]  base;
  } pend_t;

  // Ring write side
  logic [PtrW-1:0] wp_q;
  logic [PtrW-1:0] base_q;
  logic shown_q;
  logic gone_q;
  logic [TAG_W-1:0] shown_tag_q;
  logic [CT_RING_BEATS-1:0] final_q;

  // Replay
  logic run_q;
  logic [TAG_W-1:0] run_tag_q;
  logic [BEAT_IDX_W-1:0] run_idx_q;
  logic [PtrW-1:0] rp_q;
  logic out_valid_q;
  logic out_bypass_q;
  logic [TAG_W-1:0] out_tag_q;
  logic [BEAT_IDX_W-1:0] out_idx_q;
  bj_ct_beat_t bypass_q;
  bj_ct_beat_t ram_beat;

  logic hit;
  pend_t hit_entry;
  logic pend_push;
  logic pend_ready;
  logic pend_valid;
  logic pend_pop;
  pend_t pend_head;
  logic [PendCountW-1:0] pend_count;
  logic next_valid;
  pend_t next_entry;
  logic next_fits;
  logic in_ram;
  logic bypass;
  logic issue;
  logic issue_final;
  logic load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wp_q        <= '0;
      base_q      <= '0;
      shown_q     <= 1'b0;
      shown_tag_q <= '0;
      gone_q      <= 1'b0;
      final_q     <= '0;
    end else begin
      if (beat_i) begin
        wp_q <= wp_q + 1'b1;
        final_q[wp_q[CT_RING_W-1:0]] <= beat_data_i.beat.last;
      end
      if (start_i) begin
        base_q      <= wp_q;
        shown_q     <= 1'b1;
        shown_tag_q <= start_tag_i;
        gone_q      <= 1'b0;
      end else if (beat_i && wp_q - base_q == PtrW'(CT_RING_BEATS - 2)) begin
        gone_q <= 1'b1;
      end
    end
  end

  bj_ram_tp #(
      .DEPTH(CT_RING_BEATS),
      .WIDTH($bits(bj_ct_beat_t))
  ) u_ring (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (beat_i),
      .waddr_i(wp_q[CT_RING_W-1:0]),
      .wdata_i(beat_data_i),
      .re_i   (issue && in_ram),
      .raddr_i(rp_q[CT_RING_W-1:0]),
      .rdata_o(ram_beat)
  );

  // Claims of the frame on show while its first beat is in the ring. We
  // stop two slots short of the ring, so the replay's first read never meets
  // a write to the same slot. A claim of an older frame, or of one that has
  // left the ring, finds nothing to replay, and its reader takes every beat
  // from the banks.
  assign hit = replay_i.valid && shown_q && !gone_q && shown_tag_q == replay_i.tag;
  assign hit_entry.tag = replay_i.tag;
  assign hit_entry.base = base_q;

  // An idle replay takes a claim in its own cycle, later ones queue. A claim
  // that finds the queue full is not replayed, and its reader falls back to
  // the banks.
  assign next_valid = pend_valid || hit;
  assign next_entry = pend_valid ? pend_head : hit_entry;
  assign next_fits = wp_q - next_entry.base < PtrW'(CT_RING_BEATS - 1);
  assign load = next_valid && (!run_q || issue && issue_final);
  assign pend_pop = load && pend_valid;
  assign pend_push = hit && pend_ready && !(load && !pend_valid);

  bj_fifo #(
      .WIDTH($bits(pend_t)),
      .DEPTH(PendDepth)
  ) u_pend (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (pend_push),
      .in_ready_o (pend_ready),
      .in_data_i  (hit_entry),
      .out_valid_o(pend_valid),
      .out_ready_i(pend_pop),
      .out_data_o (pend_head),
      .count_o    (pend_count)
  );

  // Replay issue, from the RAM while behind and straight from the input
  // once caught up
  assign in_ram = rp_q != wp_q;
  assign bypass = !in_ram && beat_i;
  assign issue = run_q && (in_ram || bypass);
  assign issue_final = in_ram ? final_q[rp_q[CT_RING_W-1:0]] : beat_data_i.beat.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q     <= 1'b0;
      run_tag_q <= '0;
      run_idx_q <= '0;
      rp_q      <= '0;
    end else if (load) begin
      run_q     <= next_fits;
      run_tag_q <= next_entry.tag;
      run_idx_q <= '0;
      rp_q      <= next_entry.base;
    end else if (issue) begin
      run_q     <= !issue_final;
      run_idx_q <= run_idx_q + 1'b1;
      rp_q      <= rp_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_bypass_q <= 1'b0;
      out_tag_q    <= '0;
      out_idx_q    <= '0;
    end else begin
      out_valid_q  <= issue;
      out_bypass_q <= bypass;
      out_tag_q    <= run_tag_q;
      out_idx_q    <= run_idx_q;
    end
  end

  // Bypass data is qualified by out_valid_q
  always_ff @(posedge clk_i) begin
    if (bypass) bypass_q <= beat_data_i;
  end

  assign stream_o.valid = out_valid_q;
  assign stream_o.tag   = out_tag_q;
  assign stream_o.index = out_idx_q;
  assign stream_o.beat  = out_bypass_q ? bypass_q : ram_beat;

  // The ring is never overrun by the beats a replay still has to read
  `BJ_ASSERT(RingReplayInRing, run_q |-> wp_q - rp_q < PtrW'(CT_RING_BEATS))
  `BJ_ASSERT(RingStartIsBeat, start_i |-> beat_i)
  `BJ_ASSERT(RingStreamBound, stream_o.valid |-> 32'(out_idx_q) < MAX_FRAME_CELLS * BEATS_PER_CELL)
  `BJ_ASSERT_KNOWN(RingStreamValidKnown, stream_o.valid)
  `BJ_ASSERT_KNOWN(RingRunKnown, run_q)

  `BJ_COVER(RingClaimQueued, pend_push)
  `BJ_COVER(RingReplayBehind, run_q && in_ram)

  logic unused_pend;
  assign unused_pend = ^pend_count;

endmodule
