// Cut-through progress counters of an express receive context. We follow the
// last frame the context started to store: its beats and its granted cell
// writes are counted, and done and err are set once the frame's error outcome
// is final. settled tells a reader of an older frame that every cell before
// the shown frame is written.

`include "bj_assert.svh"

module bj_rx_ct_prog
  import bj_pkg::*;
#(
    parameter int NUM_BUFS = 2
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Beats stored by the context
    input  logic                     start_i,
    input  logic [        TAG_W-1:0] start_tag_i,
    input  logic                     beat_i,
    // Cell writes granted, with the frame they belong to
    input  logic                     write_i,
    input  logic                     write_end_i,
    input  logic [        TAG_W-1:0] write_tag_i,
    // Error outcome of a frame that ended normally, and of a cut frame
    input  logic                     check_i,
    input  logic [        TAG_W-1:0] check_tag_i,
    input  logic                     check_err_i,
    input  logic                     cut_i,
    // Closed cells still waiting for their write after this cycle
    input  logic [     NUM_BUFS-1:0] open_i,
    input  logic [     NUM_BUFS-1:0][TAG_W-1:0] open_tag_i,
    output bj_ct_prog_t              prog_o
);

  logic active_q;
  logic [TAG_W-1:0] tag_q;
  logic [BEAT_IDX_W-1:0] beats_q;
  logic [FRAME_CELLS_W-1:0] cells_q;
  logic done_q;
  logic err_q;
  logic settled_q;
  logic settled_d;
  logic [TAG_W-1:0] next_tag;

  logic own_write;
  logic own_check;

  assign own_write = write_i && active_q && write_tag_i == tag_q;
  assign own_check = check_i && check_tag_i == tag_q;

  // Settled against the frame shown from the next cycle on, so a frame start
  // never shows with an earlier frame's cell still open
  assign next_tag = start_i ? start_tag_i : tag_q;

  always_comb begin
    settled_d = 1'b1;
    for (int b = 0; b < NUM_BUFS; b++) begin
      if (open_i[b] && (open_tag_i[b] != next_tag || !active_q && !start_i)) settled_d = 1'b0;
    end
  end

  // Frame state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      tag_q    <= '0;
      beats_q  <= '0;
      cells_q  <= '0;
      done_q   <= 1'b0;
      err_q    <= 1'b0;
      settled_q <= 1'b1;
    end else if (start_i) begin
      active_q <= 1'b1;
      tag_q    <= start_tag_i;
      beats_q  <= BEAT_IDX_W'(1);
      cells_q  <= '0;
      done_q   <= 1'b0;
      err_q    <= 1'b0;
      settled_q <= settled_d;
    end else begin
      settled_q <= settled_d;
      if (beat_i) beats_q <= beats_q + 1'b1;
      if (own_write) cells_q <= cells_q + 1'b1;
      if (own_check) begin
        done_q <= 1'b1;
        err_q  <= check_err_i;
      end
      if (cut_i) begin
        done_q <= 1'b1;
        err_q  <= 1'b1;
      end
    end
  end

  always_comb begin
    prog_o.count.active  = active_q;
    prog_o.count.tag     = tag_q;
    prog_o.count.beats   = beats_q;
    prog_o.count.cells   = cells_q;
    prog_o.count.done    = done_q;
    prog_o.count.err     = err_q;
    prog_o.count.settled = settled_q;
  end

  `BJ_ASSERT(StartIsBeat, start_i |-> beat_i)
  `BJ_ASSERT(BeatsWhileOpen, beat_i && !start_i |-> !done_q)
  `BJ_ASSERT(BeatsBound, beat_i && !start_i |-> beats_q < BEAT_IDX_W'(MAX_FRAME_CELLS * BEATS_PER_CELL))
  `BJ_ASSERT(CellsBehindBeats, 32'(cells_q) * BEATS_PER_CELL <= 32'(beats_q) + BEATS_PER_CELL - 1)
  `BJ_ASSERT(EndOnceDone, own_write && write_end_i |-> done_q || own_check || cut_i)
  `BJ_ASSERT(ActiveStays, active_q |=> active_q)
  `BJ_ASSERT_KNOWN(ActiveKnown, active_q)
  `BJ_ASSERT_KNOWN(DoneKnown, done_q)

endmodule
