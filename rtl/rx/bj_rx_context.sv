// One receive context (express or preemptable side of a port). Beats are
// assembled into 64-octet cells in two alternating cell buffers, so a cell
// waiting for its bank write does not hold up the beats behind it. The first
// beat decides the class and any drop, the second beat sends the header, and
// a frame's last cell is written once the FCS of its final beat has been
// checked in a two-stage pipeline outside the per-beat CRC loop.

`include "bj_assert.svh"

module bj_rx_context
  import bj_pkg::*;
  import bj_crc_pkg::*;
#(
    parameter int PORT = 0,
    parameter int SIDE = 0
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             init_done_i,
    // The receive side uses enable, the PCP defaults and the time without its fraction
    /* verilator lint_off UNUSEDSIGNAL */
    input  bj_port_cfg_t                     cfg_i,
    input  bj_time_t                         time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             rx_valid_i,
    output logic                             rx_ready_o,
    input  bj_beat_t                         rx_beat_i,
    input  bj_host_rx_sb_t                   rx_host_i,
    input  bj_ts_t                           rx_ts_i,
    input  logic                             alloc_valid_i,
    input  bj_cell_t                         alloc_cell_i,
    output logic                             alloc_ready_o,
    input  logic                             alloc_dry_i,
    input  logic           [NUM_CLASSES-1:0] adm_ok_i,
    output logic                             wr_valid_o,
    input  logic                             wr_ready_i,
    output bj_wr_req_t                       wr_req_o,
    output logic                             hdr_valid_o,
    input  logic                             hdr_ready_i,
    output bj_hdr_t                          hdr_o,
    output logic                             end_valid_o,
    output bj_end_t                          end_o,
    input  logic                             retire_i,
    output bj_rx_stat_t                      stat_o,
    input  bj_ct_replay_t                    ct_replay_i,
    output bj_ct_prog_t                      ct_prog_o,
    output bj_ct_stream_t                    ct_stream_o
);

  localparam int NumBufs = 2;
  localparam int NumSlots = 3;
  localparam int SlotCntW = 2;
  localparam int BeatW = $clog2(BEATS_PER_CELL);
  localparam int KeepCntW = $clog2(KEEP_W + 1);
  localparam int HdrFifoDepth = 4;
  localparam int HdrFifoCntW = $clog2(HdrFifoDepth + 1);
  localparam int OpenW = 2;
  localparam int OctetCrcW = 32 + 8;
  localparam int HalfOctets = KEEP_W / 2;
  localparam int HalfBits = DATA_W / 2;
  localparam bj_stream_t Stream = stream_of(PORT, SIDE);
  localparam logic [FRAME_CELLS_W-1:0] FinalCell = FRAME_CELLS_W'(MAX_FRAME_CELLS - 1);
  localparam logic [BeatW-1:0] CloseBeat = BeatW'(BEATS_PER_CELL - 1);
  localparam logic [SlotCntW-1:0] SlotsFull = SlotCntW'(NumSlots);
  localparam logic [COMMIT_CNT_W-1:0] CommitFull = COMMIT_CNT_W'(COMMIT_DEPTH);
  localparam bit CtCapable = PORT < NUM_NET_PORTS && SIDE == SIDE_EXP;

  typedef enum logic [1:0] {
    BUF_FREE,
    BUF_CHECK,
    BUF_TAIL,
    BUF_WRITE
  } buf_state_e;

  // One-octet CRC matrix for the partial last beat
  localparam logic [31:0][CRC_BEAT_W-1:0] OctetMatrix = crc_matrix(1);

  function automatic logic [31:0] crc_octets(
      input logic [31:0] crc, input logic [HalfBits-1:0] data, input logic [HalfOctets-1:0] keep);
    logic [31:0] result;
    logic [31:0] next;
    result = crc;
    for (int i = 0; i < HalfOctets; i++) begin
      for (int j = 0; j < 32; j++) begin
        next[j] = ^({data[8*i+:8], result} & OctetMatrix[j][OctetCrcW-1:0]);
      end
      if (keep[i]) result = next;
    end
    return result;
  endfunction

  function automatic logic [KeepCntW-1:0] count_keep(input logic [KEEP_W-1:0] keep);
    logic [KeepCntW-1:0] count;
    count = '0;
    for (int i = 0; i < KEEP_W; i++) count += KeepCntW'(keep[i]);
    return count;
  endfunction

  // Owned cells, slot 0 is the cell being filled
  bj_cell_t [NumSlots-1:0] slot_q;
  bj_cell_t [NumSlots-1:0] slot_d;
  logic [SlotCntW-1:0] slot_cnt_q;
  logic [SlotCntW-1:0] slot_cnt_d;
  logic [SlotCntW-1:0] slot_cnt_kept;

  // Frame state
  logic in_frame_q;
  logic discard_q;
  logic tail_wait_q;
  logic tail_buf_q;
  logic [BeatW-1:0] beat_q;
  logic [FRAME_CELLS_W-1:0] cells_q;
  logic [LEN_W-1:0] octets_q;
  logic [31:0] crc_q;
  bj_class_t class_q;
  logic [TAG_W-1:0] frame_tag_q;
  logic [TAG_W-1:0] tag_q;
  bj_host_rx_sb_t host_q;
  bj_cell_t head_q;
  bj_cell_t cell1_q;
  bj_cell_t cell2_q;
  logic [COMMIT_CNT_W-1:0] pending_q;
  logic [OpenW-1:0] open_q;

  // Cell buffers
  buf_state_e [NumBufs-1:0] buf_state_q;
  bj_wr_req_t [NumBufs-1:0] buf_req_q;
  bj_end_t [NumBufs-1:0] buf_end_q;
  logic [NumBufs-1:0] buf_is_end_q;
  logic [NumBufs-1:0] buf_tuser_q;
  logic [NumBufs-1:0] buf_runt_q;
  bj_cast_e [NumBufs-1:0] buf_cast_q;
  bj_cast_e frame_cast;
  bj_cast_e cast_q;
  logic fill_q;
  logic write_q;

  // FCS check pipeline
  logic check1_valid_q;
  logic check1_buf_q;
  logic [31:0] check1_crc_q;
  logic [DATA_W-1:0] check1_data_q;
  logic [KEEP_W-1:0] check1_keep_q;
  logic check2_valid_q;
  logic check2_buf_q;
  logic [31:0] check2_crc_q;
  logic [HalfBits-1:0] check2_data_q;
  logic [HalfOctets-1:0] check2_keep_q;
  logic [31:0] check_crc;
  logic check_bad;
  bj_rxerr_e check_cause;

  // End record and statistics
  logic end_valid_q;
  bj_end_t end_q;
  bj_rx_stat_t stat_q;
  bj_rx_stat_t stat_d;

  // Beat decode
  logic accept;
  logic first_beat;
  logic storing;
  logic buf_free;
  logic hdr_beat;
  logic need_cells;
  logic hdr_room;
  logic ctag;
  logic [PCP_W-1:0] pcp;
  bj_class_t frame_class;
  logic drop_port_down;
  logic drop_short;
  logic drop_commit;
  logic drop_admission;
  logic drop_any;
  logic start_store;
  logic write_beat;
  logic frame_end;
  logic [KeepCntW-1:0] beat_octets;
  logic [CELL_COUNT_W-1:0] cell_octets;
  logic [LEN_W-1:0] frame_octets;
  logic [31:0] crc_in;
  logic [31:0] crc_next;
  logic cell_close;
  logic cut_oversize;
  logic cut_trunc;
  logic close_last;
  logic hdr_push;
  logic [DATA_W-1:0] hdr_mask;
  bj_hdr_t hdr_in;
  logic [HdrFifoCntW-1:0] hdr_count;
  logic grant;
  logic end_emit;
  logic alloc_push;
  bj_ts_t frame_ts;

  // Ready
  assign first_beat = !in_frame_q;
  assign storing = in_frame_q && !discard_q;
  assign buf_free = buf_state_q[fill_q] == BUF_FREE;
  assign hdr_beat = storing && cells_q == '0 && beat_q == BeatW'(1);
  assign need_cells = storing && beat_q == CloseBeat && cells_q != FinalCell;

  always_comb begin
    rx_ready_o = 1'b0;
    if (init_done_i) begin
      if (first_beat) begin
        rx_ready_o = buf_free && (slot_cnt_q != '0 || alloc_dry_i);
      end else if (discard_q) begin
        rx_ready_o = 1'b1;
      end else begin
        rx_ready_o = buf_free && (!hdr_beat || hdr_room) &&
            (!need_cells || slot_cnt_q == SlotsFull || alloc_dry_i);
      end
    end
  end

  assign accept = rx_valid_i && rx_ready_o;

  // Class and drops at the first beat
  assign ctag = {rx_beat_i.data[8*12+:8], rx_beat_i.data[8*13+:8]} == TPID_CTAG;
  assign pcp = ctag ? rx_beat_i.data[8*14+5+:PCP_W] : cfg_i.default_pcp;

  always_comb begin
    frame_class = cfg_i.prio_map[pcp];
    if (PORT == MGMT_PORT && rx_host_i.directed) frame_class = rx_host_i.tclass;
  end

  assign drop_port_down = !cfg_i.enable;
  assign drop_short = rx_beat_i.last;
  assign drop_commit = pending_q == CommitFull;
  assign drop_admission = !adm_ok_i[frame_class] || slot_cnt_q == '0;
  assign drop_any = drop_port_down || drop_short || drop_commit || drop_admission;
  assign start_store = accept && first_beat && !drop_any;

  // Segmentation
  assign write_beat = start_store || (accept && storing);
  assign frame_end = accept && rx_beat_i.last;
  assign beat_octets = count_keep(rx_beat_i.keep);
  assign cell_octets = CELL_COUNT_W'({beat_q, 4'b0000}) + CELL_COUNT_W'(beat_octets);
  assign frame_octets = octets_q + LEN_W'(beat_octets);
  assign cell_close = write_beat && (beat_q == CloseBeat || rx_beat_i.last);
  assign cut_oversize = cell_close && !rx_beat_i.last && cells_q == FinalCell;
  assign cut_trunc = cell_close && !rx_beat_i.last && !cut_oversize && slot_cnt_q != SlotsFull;
  assign close_last = cell_close && (rx_beat_i.last || cut_oversize || cut_trunc);

  assign crc_in = first_beat ? CRC_SEED : crc_q;
  assign crc_next = crc_beat(crc_in, rx_beat_i.data);

  // Header
  assign hdr_push = accept && hdr_beat;

  always_comb begin
    for (int i = 0; i < KEEP_W; i++) hdr_mask[8*i+:8] = {8{rx_beat_i.keep[i]}};
  end

  always_comb begin
    hdr_in        = '0;
    hdr_in.data   = {rx_beat_i.data & hdr_mask, buf_req_q[fill_q].row.data[DATA_W-1:0]};
    hdr_in.len    = HDR_LEN_W'(KEEP_W) + HDR_LEN_W'(beat_octets);
    hdr_in.stream = Stream;
    hdr_in.tag    = frame_tag_q;
    hdr_in.head   = head_q;
    hdr_in.aclass = class_q;
    hdr_in.host   = host_q;
  end

  bj_fifo #(
      .WIDTH($bits(bj_hdr_t)),
      .DEPTH(HdrFifoDepth)
  ) u_hdr_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (hdr_push),
      .in_ready_o (hdr_room),
      .in_data_i  (hdr_in),
      .out_valid_o(hdr_valid_o),
      .out_ready_i(hdr_ready_i),
      .out_data_o (hdr_o),
      .count_o    (hdr_count)
  );

  // Owned cells
  assign alloc_ready_o = init_done_i && slot_cnt_q != SlotsFull;
  assign alloc_push = alloc_valid_i && alloc_ready_o;
  assign slot_cnt_kept = slot_cnt_q - SlotCntW'(cell_close);

  always_comb begin
    slot_d = slot_q;
    if (cell_close) slot_d = {slot_q[NumSlots-1], slot_q[NumSlots-1:1]};
    if (alloc_push) slot_d[slot_cnt_kept] = alloc_cell_i;
    slot_cnt_d = slot_cnt_kept + SlotCntW'(alloc_push);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q     <= '0;
      slot_cnt_q <= '0;
    end else begin
      slot_q     <= slot_d;
      slot_cnt_q <= slot_cnt_d;
    end
  end

  // Frame state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q  <= 1'b0;
      discard_q   <= 1'b0;
      tail_wait_q <= 1'b0;
      tail_buf_q  <= 1'b0;
      beat_q      <= '0;
      cells_q     <= '0;
      octets_q    <= '0;
      crc_q       <= CRC_SEED;
      class_q     <= '0;
      frame_tag_q <= '0;
      tag_q       <= '0;
      host_q      <= '0;
      cast_q      <= CAST_UNICAST;
      head_q      <= '0;
      cell1_q     <= '0;
      cell2_q     <= '0;
      pending_q   <= '0;
      open_q      <= '0;
    end else begin
      if (accept && first_beat) begin
        frame_tag_q <= tag_q;
        class_q     <= frame_class;
        head_q      <= slot_q[0];
        host_q      <= PORT == MGMT_PORT ? rx_host_i : '0;
        cast_q      <= frame_cast;
      end

      if (write_beat) begin
        beat_q   <= beat_q + 1'b1;
        octets_q <= frame_octets;
        crc_q    <= crc_next;
      end

      if (cell_close) begin
        cells_q <= cells_q + 1'b1;
        if (cells_q == '0) begin
          cell1_q <= slot_q[1];
          cell2_q <= slot_q[2];
        end
      end

      if (accept && first_beat && !rx_beat_i.last) begin
        in_frame_q <= 1'b1;
        discard_q  <= drop_any;
      end

      if (cut_oversize || cut_trunc) begin
        discard_q   <= 1'b1;
        tail_wait_q <= 1'b1;
        tail_buf_q  <= fill_q;
      end

      if (frame_end) begin
        in_frame_q  <= 1'b0;
        discard_q   <= 1'b0;
        tail_wait_q <= 1'b0;
        beat_q      <= '0;
        cells_q     <= '0;
        octets_q    <= '0;
      end

      if (hdr_push) tag_q <= tag_q + 1'b1;
      pending_q <= pending_q + COMMIT_CNT_W'(hdr_push) - COMMIT_CNT_W'(retire_i);
      open_q    <= open_q + OpenW'(hdr_push) - OpenW'(end_emit);
    end
  end

  // FCS check of the last beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check1_valid_q <= 1'b0;
      check2_valid_q <= 1'b0;
    end else begin
      check1_valid_q <= write_beat && rx_beat_i.last;
      check2_valid_q <= check1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_beat && rx_beat_i.last) begin
      check1_buf_q  <= fill_q;
      check1_crc_q  <= crc_in;
      check1_data_q <= rx_beat_i.data;
      check1_keep_q <= rx_beat_i.keep;
    end
    if (check1_valid_q) begin
      check2_buf_q <= check1_buf_q;
      check2_crc_q <= crc_octets(
          check1_crc_q, check1_data_q[HalfBits-1:0], check1_keep_q[HalfOctets-1:0]
      );
      check2_data_q <= check1_data_q[DATA_W-1:HalfBits];
      check2_keep_q <= check1_keep_q[KEEP_W-1:HalfOctets];
    end
  end

  assign check_crc = crc_octets(check2_crc_q, check2_data_q, check2_keep_q);
  assign check_bad = check_crc != CRC_RESIDUE;

  // Error priority: tuser, oversize, truncation, runt, FCS
  always_comb begin
    check_cause = RXERR_NONE;
    if (buf_tuser_q[check2_buf_q]) check_cause = RXERR_TUSER;
    else if (buf_runt_q[check2_buf_q]) check_cause = RXERR_RUNT;
    else if (check_bad) check_cause = RXERR_FCS;
  end

  // Cell buffers
  assign grant = wr_valid_o && wr_ready_i;
  assign end_emit = grant && buf_is_end_q[write_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < NumBufs; b++) buf_state_q[b] <= BUF_FREE;
      fill_q  <= 1'b0;
      write_q <= 1'b0;
    end else begin
      if (cell_close) begin
        fill_q <= !fill_q;
        if (rx_beat_i.last) buf_state_q[fill_q] <= BUF_CHECK;
        else if (close_last) buf_state_q[fill_q] <= BUF_TAIL;
        else buf_state_q[fill_q] <= BUF_WRITE;
      end
      if (check2_valid_q) buf_state_q[check2_buf_q] <= BUF_WRITE;
      if (frame_end && tail_wait_q) buf_state_q[tail_buf_q] <= BUF_WRITE;
      if (grant) begin
        buf_state_q[write_q] <= BUF_FREE;
        write_q <= !write_q;
      end
    end
  end

  // Port 8 takes the stamp that the gearbox caught at the host's first beat
  assign frame_ts = PORT == MGMT_PORT ? rx_ts_i : {time_i.sec, time_i.ns};

  // Buffer contents need no reset, their state does
  always_ff @(posedge clk_i) begin
    if (write_beat) begin
      buf_req_q[fill_q].row.data[DATA_W*beat_q+:DATA_W] <= rx_beat_i.data;
      if (beat_q == '0) begin
        buf_req_q[fill_q].row.ts <= first_beat ? frame_ts : '0;
      end
    end

    if (cell_close) begin
      buf_req_q[fill_q].addr <= slot_q[0];
      buf_req_q[fill_q].unused <= 1'b0;
      buf_req_q[fill_q].aclass <= class_q;
      buf_req_q[fill_q].row.next1 <= slot_q[1];
      buf_req_q[fill_q].row.next2 <= slot_q[2];
      buf_req_q[fill_q].row.count <= cell_octets;
      buf_req_q[fill_q].row.first <= cells_q == '0;
      buf_req_q[fill_q].row.last <= close_last;
      buf_req_q[fill_q].row.err <= cut_oversize || cut_trunc;
      buf_is_end_q[fill_q] <= close_last;
      buf_tuser_q[fill_q] <= rx_beat_i.err;
      buf_runt_q[fill_q] <= frame_octets < LEN_W'(MIN_FRAME_OCTETS);
      buf_cast_q[fill_q] <= cast_q;
      buf_end_q[fill_q].len <= frame_octets;
      buf_end_q[fill_q].cells <= cells_q + 1'b1;
      buf_end_q[fill_q].err <= cut_oversize ? RXERR_OVERSIZE : cut_trunc ? RXERR_TRUNC : RXERR_NONE;
      buf_end_q[fill_q].cell0 <= head_q;
      buf_end_q[fill_q].cell1 <= cells_q == '0 ? slot_q[1] : cell1_q;
      buf_end_q[fill_q].cell2 <= cells_q == '0 ? slot_q[2] : cell2_q;
      buf_end_q[fill_q].tag <= frame_tag_q;
    end

    if (check2_valid_q) begin
      buf_req_q[check2_buf_q].row.err <= check_cause != RXERR_NONE;
      buf_end_q[check2_buf_q].err     <= check_cause;
    end

    if (frame_end && tail_wait_q && rx_beat_i.err) begin
      buf_end_q[tail_buf_q].err <= RXERR_TUSER;
    end
  end

  assign wr_valid_o = buf_state_q[write_q] == BUF_WRITE;
  assign wr_req_o   = buf_req_q[write_q];

  // Destination kind from the DA in octets 0 to 5
  always_comb begin
    if (rx_beat_i.data[MAC_W-1:0] == '1) frame_cast = CAST_BROADCAST;
    else if (rx_beat_i.data[0]) frame_cast = CAST_MULTICAST;
    else frame_cast = CAST_UNICAST;
  end

  // End record and statistics; a frame counts when its end record leaves,
  // because only then is its length known
  always_comb begin
    stat_d = '0;
    stat_d.drop_port_down = accept && first_beat && drop_port_down;
    stat_d.drop_short = accept && first_beat && !drop_port_down && drop_short;
    stat_d.drop_commit_full = accept && first_beat && !drop_port_down && !drop_short && drop_commit;
    stat_d.drop_admission   = accept && first_beat && !drop_port_down && !drop_short &&
        !drop_commit && drop_admission;
    if (end_emit) begin
      stat_d.frame        = 1'b1;
      stat_d.len          = buf_end_q[write_q].len;
      stat_d.cast         = buf_cast_q[write_q];
      stat_d.err_tuser    = buf_end_q[write_q].err == RXERR_TUSER;
      stat_d.err_fcs      = buf_end_q[write_q].err == RXERR_FCS;
      stat_d.err_runt     = buf_end_q[write_q].err == RXERR_RUNT;
      stat_d.err_oversize = buf_end_q[write_q].err == RXERR_OVERSIZE;
      stat_d.err_trunc    = buf_end_q[write_q].err == RXERR_TRUNC;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_valid_q <= 1'b0;
      stat_q      <= '0;
    end else begin
      end_valid_q <= end_emit;
      stat_q      <= stat_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (end_emit) end_q <= buf_end_q[write_q];
  end

  assign end_valid_o = end_valid_q;
  assign end_o = end_q;
  assign stat_o = stat_q;

  // Cut-through progress and stream
  if (CtCapable) begin : g_ct
    logic [NumBufs-1:0] open_cell;
    logic [NumBufs-1:0][TAG_W-1:0] open_tag;
    bj_ct_beat_t ring_beat;

    for (genvar b = 0; b < NumBufs; b++) begin : g_open
      assign open_cell[b] = buf_state_q[b] != BUF_FREE && !(grant && write_q == 1'(b));
      assign open_tag[b]  = buf_end_q[b].tag;
    end

    bj_rx_ct_prog #(
        .NUM_BUFS(NumBufs)
    ) u_ct_prog (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .start_i    (start_store),
        .start_tag_i(tag_q),
        .beat_i     (write_beat),
        .write_i    (grant),
        .write_end_i(buf_is_end_q[write_q]),
        .write_tag_i(buf_end_q[write_q].tag),
        .check_i    (check2_valid_q),
        .check_tag_i(buf_end_q[check2_buf_q].tag),
        .check_err_i(check_cause != RXERR_NONE),
        .cut_i      (cut_oversize || cut_trunc),
        .open_i     (open_cell),
        .open_tag_i (open_tag),
        .prog_o     (ct_prog_o)
    );

    // The beat that closes a cut frame is its last in the ring
    always_comb begin
      ring_beat.beat = rx_beat_i;
      ring_beat.beat.last = close_last;
      ring_beat.beat.err = rx_beat_i.err || cut_oversize || cut_trunc;
      ring_beat.addr = slot_q[0];
    end

    bj_rx_ct_ring u_ct_ring (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .start_i    (start_store),
        .start_tag_i(tag_q),
        .beat_i     (write_beat),
        .beat_data_i(ring_beat),
        .replay_i   (ct_replay_i),
        .stream_o   (ct_stream_o)
    );
  end else begin : g_no_ct
    logic unused_replay;

    assign ct_prog_o = '0;
    assign ct_stream_o = '0;
    assign unused_replay = ^ct_replay_i;
  end

  // Handshakes
  `BJ_ASSERT(RxInStable, rx_valid_i && !rx_ready_o |=> rx_valid_i && $stable(rx_beat_i))
  `BJ_ASSERT(AllocInStable, alloc_valid_i && !alloc_ready_o |=> alloc_valid_i && $stable
                            (alloc_cell_i))
  `BJ_ASSERT(WrOutStable, wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(wr_req_o))
  `BJ_ASSERT(HdrOutStable, hdr_valid_o && !hdr_ready_i |=> hdr_valid_o && $stable(hdr_o))
  // A header with none queued ahead reaches the arbiter the cycle after its second beat
  `BJ_ASSERT(HdrIssuedNextCycle,
             hdr_push && hdr_count == '0 |=> hdr_valid_o && hdr_o.tag == $past(hdr_in.tag))
  `BJ_ASSERT(NoReadyBeforeInit, !init_done_i |-> !rx_ready_o && !alloc_ready_o)
  `BJ_ASSERT_KNOWN(RxReadyKnown, rx_ready_o)
  `BJ_ASSERT_KNOWN(WrValidKnown, wr_valid_o)
  `BJ_ASSERT_KNOWN(EndValidKnown, end_valid_o)

  // Header FIFO and commit credit
  `BJ_ASSERT(HdrPushHasRoom, hdr_push |-> hdr_room)
  `BJ_ASSERT(HdrFifoBound, hdr_count <= HdrFifoCntW'(HdrFifoDepth))
  `BJ_ASSERT(PendingBound, pending_q <= CommitFull)
  `BJ_ASSERT(RetireHasFrame, retire_i |-> pending_q != '0)

  // Cell ownership
  `BJ_ASSERT(CloseOwnsCell, cell_close |-> slot_cnt_q != '0)
  `BJ_ASSERT(CloseOwnsNext, cell_close && !close_last |-> slot_cnt_q == SlotsFull)
  `BJ_ASSERT(TruncOnlyDry, cut_trunc |-> alloc_dry_i)
  `BJ_ASSERT(FillIntoFree, write_beat |-> buf_free)

  // One end record per header
  `BJ_ASSERT(OpenBound, open_q <= OpenW'(2))
  `BJ_ASSERT(EndHasHeader, end_emit |-> open_q != '0)

endmodule
