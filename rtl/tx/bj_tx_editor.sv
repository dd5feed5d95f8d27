// Tag edits and FCS of one transmit side. The shaping stage turns each raw
// beat into a beat of the edited body. A push moves the data four octets back
// using the previous beat, a pop moves it four octets forward using the first
// octets of the next beat, and a popped frame is padded to 60 octets. The CRC
// stage runs one flat XOR tree per beat, and the FCS stage behind it appends
// the new FCS, which can take one beat more than the body. Unedited frames
// pass through with their own FCS. A cut-through frame starts with an unknown
// length, counted as the largest one, and its counts are corrected by the
// true length, which arrives at the latest with the raw beat before the last.
// Its FCS is always computed, and complemented when the frame is stomped.

`include "bj_assert.svh"

module bj_tx_editor
  import bj_pkg::*;
  import bj_crc_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 start_i,
    input  bj_edit_e             start_edit_i,
    input  logic     [LEN_W-1:0] start_len_i,
    input  logic     [VID_W-1:0] start_vid_i,
    input  logic     [PCP_W-1:0] start_pcp_i,
    input  logic                 start_yellow_i,
    input  logic                 start_ct_i,
    input  logic                 head_err_i,
    // Length of a cut-through frame, with this raw beat or the next the last
    input  logic                 end_valid_i,
    input  logic     [LEN_W-1:0] end_len_i,
    // Keeps the first beat of a frame from being offered
    input  logic                 block_first_i,
    // Raw beats
    input  logic                 beat_valid_i,
    output logic                 beat_ready_o,
    input  bj_beat_t             beat_i,
    input  logic                 beat_first_i,
    input  logic     [     31:0] beat_peek_i,
    output logic                 need_peek_o,
    // MAC service transmit
    output logic                 tx_valid_o,
    input  logic                 tx_ready_i,
    output bj_beat_t             tx_beat_o,
    // First beat of a frame offered, tvalid rising
    output logic                 frame_o,
    output logic                 done_o,
    // Handshake of the last beat of the side's own frame
    output logic                 end_o,
    // Only the frame's last beat is left, in the output register
    output logic                 tail_o,
    // The output register still holds the previous frame's last beat
    output logic                 prev_o,
    // First beat of a frame moves into the output register
    output logic                 first_o
);

  localparam int OctetW = $clog2(KEEP_W + 1);
  localparam int WordW = DATA_W / 4;
  localparam logic [LEN_W-1:0] PopPadBelow = LEN_W'(PAD_OCTETS + 8);
  localparam logic [LEN_W-1:0] LenUnknown = '1;

  // Frame settings
  bj_edit_e edit_q;
  logic [VID_W-1:0] vid_q;
  logic [PCP_W-1:0] pcp_q;
  logic yellow_q;
  logic [LEN_W-1:0] rem_q;
  logic [LEN_W-1:0] real_q;
  logic ct_q;
  logic len_known_q;
  logic [WordW-1:0] prev_q;
  logic first_pending_q;
  logic raw_end_q;
  logic out_end_q;
  logic prev_frame_q;

  // Shaping stage output
  logic s1_valid_q;
  bj_beat_t s1_beat_q;
  logic s1_edited_q;
  logic s1_first_q;
  logic [OctetW-1:0] s1_count_q;

  // CRC stage output
  logic [31:0] crc_q;
  logic c_valid_q;
  bj_beat_t c_beat_q;
  logic c_edited_q;
  logic c_first_q;
  logic [OctetW-1:0] c_count_q;
  logic [31:0] c_fcs_q;

  // FCS stage output
  logic out_valid_q;
  bj_beat_t out_beat_q;
  logic spill_valid_q;
  bj_beat_t spill_q;
  logic out_first_q;
  logic shown_q;

  logic s1_free;
  logic raw_last;
  logic out_last;
  logic own_last;
  logic raw_fire;
  logic emit;
  logic edited;
  logic [DATA_W-1:0] shaped;
  logic [LEN_W-1:0] real_limit;
  logic [LEN_W-1:0] start_length;
  bj_beat_t emit_beat;
  logic [OctetW-1:0] emit_count;
  logic [LEN_W-1:0] rem_next;
  logic [LEN_W-1:0] real_next;
  logic [15:0] tci;
  logic c_tagged;
  logic len_fix;
  logic [LEN_W-1:0] rem_fix;
  logic [LEN_W-1:0] real_fix;
  logic [LEN_W-1:0] rem_cur;
  logic [LEN_W-1:0] real_cur;

  logic c_load;
  logic c_free;
  logic [31:0] crc_in;
  logic [31:0] crc_next;
  logic [DATA_W-1:0] short_data;
  logic [DATA_W-1:0] short_aligned;
  logic [31:0] short_carry;
  logic [31:0] short_crc;
  logic beat_full;
  logic stomp_end;

  logic out_free;
  logic out_fire;
  logic out_blocked;
  logic s2_take;
  logic spill_send;
  logic [31:0] fcs;
  logic [DATA_W-1:0] fcs_shifted;
  bj_beat_t fcs_beat;
  bj_beat_t fcs_spill;
  logic fcs_spills;

  assign edited = edit_q != EDIT_KEEP || ct_q || yellow_q;
  assign start_length = start_ct_i ? LenUnknown : start_len_i;
  assign tci = {pcp_q, yellow_q, vid_q};
  assign c_tagged = beat_i.data[111:96] == 16'h0081;
  assign s1_free = !s1_valid_q || c_load;
  assign beat_ready_o = s1_free;
  assign raw_fire = beat_valid_i && beat_ready_o;
  assign need_peek_o = edit_q == EDIT_POP;

  // Cut-through length correction, applied once
  assign len_fix = ct_q && !len_known_q && end_valid_i;
  assign real_fix = LenUnknown - end_len_i;
  // A popped runt is not padded, because its body would outgrow its raw beats
  assign rem_fix = edit_q == EDIT_POP && end_len_i < PopPadBelow
      && end_len_i >= LEN_W'(MIN_FRAME_OCTETS) ? LenUnknown - PopPadBelow : real_fix;
  assign rem_cur = len_fix ? rem_q - rem_fix : rem_q;
  assign real_cur = len_fix ? real_q - real_fix : real_q;

  // Body octets of this beat
  always_comb begin
    shaped = beat_i.data;
    emit   = raw_fire;
    case (edit_q)
      EDIT_PUSH: begin
        if (beat_first_i) shaped = {tci[7:0], tci[15:8], 8'h00, 8'h81, beat_i.data[3*WordW-1:0]};
        else shaped = {beat_i.data[3*WordW-1:0], prev_q};
      end
      EDIT_POP: begin
        if (!beat_first_i) shaped[3*WordW-1:0] = beat_i.data[DATA_W-1:WordW];
        shaped[DATA_W-1-:WordW] = beat_peek_i;
        emit = raw_fire && rem_cur != '0;
      end
      EDIT_REWRITE: begin
        if (beat_first_i) begin
          shaped[119:112] = {beat_i.data[119:117], beat_i.data[116] || yellow_q, vid_q[11:8]};
          shaped[127:120] = vid_q[7:0];
        end
        emit = raw_fire && rem_cur != '0;
      end
      // A kept frame leaves tagged only when it arrived with a C-tag
      default: begin
        if (beat_first_i && yellow_q && c_tagged) shaped[116] = 1'b1;
        if (yellow_q) emit = raw_fire && rem_cur != '0;
      end
    endcase
    if (ct_q) emit = raw_fire && rem_cur != '0;
  end

  assign real_limit = edit_q == EDIT_POP ? real_cur : rem_cur;
  assign emit_count = rem_cur >= LEN_W'(KEEP_W) ? OctetW'(KEEP_W) : OctetW'(rem_cur);
  assign rem_next   = rem_cur >= LEN_W'(KEEP_W) ? rem_cur - LEN_W'(KEEP_W) : '0;
  assign real_next  = real_cur >= LEN_W'(KEEP_W) ? real_cur - LEN_W'(KEEP_W) : '0;

  always_comb begin
    emit_beat = beat_i;
    if (edited) begin
      for (int i = 0; i < KEEP_W; i++) begin
        emit_beat.keep[i] = LEN_W'(i) < rem_cur;
        emit_beat.data[i*8+:8] = LEN_W'(i) < real_limit ? shaped[i*8+:8] : 8'h00;
      end
      emit_beat.last = rem_cur <= LEN_W'(KEEP_W);
      emit_beat.err  = head_err_i;
    end
  end

  // Shaping stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edit_q          <= EDIT_KEEP;
      vid_q           <= '0;
      pcp_q           <= '0;
      yellow_q        <= 1'b0;
      rem_q           <= '0;
      real_q          <= '0;
      ct_q            <= 1'b0;
      len_known_q     <= 1'b0;
      first_pending_q <= 1'b0;
      s1_valid_q      <= 1'b0;
      s1_edited_q     <= 1'b0;
      s1_first_q      <= 1'b0;
      s1_count_q      <= '0;
    end else if (start_i) begin
      edit_q          <= start_edit_i;
      vid_q           <= start_vid_i;
      pcp_q           <= start_pcp_i;
      yellow_q        <= start_yellow_i && !start_ct_i;
      first_pending_q <= 1'b1;
      ct_q            <= start_ct_i;
      len_known_q     <= 1'b0;
      real_q          <= start_length - LEN_W'(8);
      case (start_edit_i)
        EDIT_PUSH: rem_q <= start_length;
        EDIT_POP:
        rem_q <= start_length < PopPadBelow ? LEN_W'(PAD_OCTETS) : start_length - LEN_W'(8);
        default: rem_q <= start_length - LEN_W'(4);
      endcase
    end else begin
      if (emit && edited) begin
        rem_q  <= rem_next;
        real_q <= real_next;
      end else if (raw_fire && len_fix) begin
        rem_q  <= rem_cur;
        real_q <= real_cur;
      end
      if (raw_fire && len_fix) len_known_q <= 1'b1;

      if (emit) begin
        first_pending_q <= 1'b0;
        s1_valid_q      <= 1'b1;
        s1_edited_q     <= edited;
        s1_first_q      <= first_pending_q;
        s1_count_q      <= emit_count;
      end else if (c_load) begin
        s1_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (raw_fire) prev_q <= beat_i.data[DATA_W-1-:WordW];
    if (emit) s1_beat_q <= emit_beat;
  end

  // Stage handshakes. A held first beat waits in the output register with
  // tvalid low, so the block can follow a hold that rises in this cycle.
  assign out_blocked = out_first_q && !shown_q && block_first_i;
  assign tx_valid_o = out_valid_q && !out_blocked;
  assign out_fire = tx_valid_o && tx_ready_i;
  assign out_free = !out_valid_q || out_fire;
  assign spill_send = spill_valid_q && out_free;
  assign s2_take = c_valid_q && out_free && !spill_valid_q;
  assign c_free = !c_valid_q || s2_take;
  assign c_load = s1_valid_q && c_free;

  // CRC stage
  assign crc_in = s1_first_q ? CRC_SEED : crc_q;
  assign crc_next = crc_beat(crc_in, s1_beat_q.data);
  assign beat_full = &s1_beat_q.keep;

  // A short beat is always the last of its frame and stays out of the loop.
  // We fold the state into its first four octets, move the octets to the top
  // of the beat and run the same flat tree from a zero state, because leading
  // zero octets leave a zero state unchanged. Below four octets the unused
  // state bits are carried past the tree.
  always_comb begin
    short_data = '0;
    for (int i = 0; i < KEEP_W; i++) begin
      if (s1_beat_q.keep[i]) short_data[i*8+:8] = s1_beat_q.data[i*8+:8];
      if (i < 4 && s1_beat_q.keep[i]) short_data[i*8+:8] ^= crc_in[i*8+:8];
    end
    short_aligned = short_data << {OctetW'(KEEP_W) - s1_count_q, 3'b000};
    short_carry   = s1_count_q < OctetW'(4) ? crc_in >> {s1_count_q, 3'b000} : '0;
  end

  assign short_crc = crc_beat('0, short_aligned) ^ short_carry;

  // A stomped cut-through frame carries the complement of its FCS
  assign stomp_end = ct_q && s1_beat_q.last && s1_beat_q.err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q     <= '0;
      c_valid_q <= 1'b0;
    end else begin
      if (c_load) crc_q <= crc_next;

      if (c_load) c_valid_q <= 1'b1;
      else if (s2_take) c_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_load) begin
      c_beat_q   <= s1_beat_q;
      c_edited_q <= s1_edited_q;
      c_first_q  <= s1_first_q;
      c_count_q  <= s1_count_q;
      c_fcs_q    <= (beat_full ? crc_next : short_crc) ^ {32{!(stomp_end)}};
    end
  end

  // FCS stage
  assign fcs = c_fcs_q;
  assign fcs_shifted = DATA_W'({96'd0, fcs} << {c_count_q, 3'b000});
  assign fcs_spills = c_count_q > OctetW'(KEEP_W - 4);

  always_comb begin
    fcs_beat  = c_beat_q;
    fcs_spill = '0;
    if (c_edited_q) begin
      fcs_beat.last = 1'b0;
      fcs_beat.err  = 1'b0;
      if (c_beat_q.last) begin
        fcs_beat.data = c_beat_q.data | fcs_shifted;
        fcs_beat.last = !fcs_spills;
        fcs_beat.err  = !fcs_spills && c_beat_q.err;
        for (int i = 0; i < KEEP_W; i++) begin
          fcs_beat.keep[i] = OctetW'(i) < c_count_q + OctetW'(4) || fcs_spills;
        end
        fcs_spill.data = DATA_W'(fcs >> {OctetW'(KEEP_W) - c_count_q, 3'b000});
        for (int i = 0; i < KEEP_W; i++) begin
          fcs_spill.keep[i] = OctetW'(i) + OctetW'(KEEP_W - 4) < c_count_q;
        end
        fcs_spill.last = 1'b1;
        fcs_spill.err  = c_beat_q.err;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q   <= 1'b0;
      out_beat_q    <= '0;
      spill_valid_q <= 1'b0;
      spill_q       <= '0;
      out_first_q   <= 1'b0;
      shown_q       <= 1'b0;
    end else begin
      shown_q <= tx_valid_o && !tx_ready_i;
      if (spill_send) begin
        out_valid_q   <= 1'b1;
        out_beat_q    <= spill_q;
        spill_valid_q <= 1'b0;
        out_first_q   <= 1'b0;
      end else if (s2_take) begin
        out_valid_q <= 1'b1;
        out_beat_q  <= fcs_beat;
        out_first_q <= c_first_q;
        if (c_edited_q && c_beat_q.last && fcs_spills) begin
          spill_valid_q <= 1'b1;
          spill_q       <= fcs_spill;
        end
      end else if (out_free) begin
        out_valid_q <= 1'b0;
        out_first_q <= 1'b0;
      end
    end
  end

  assign tx_beat_o = out_beat_q;
  assign frame_o = tx_valid_o && out_first_q && !shown_q;
  // The side is free once the last beat has left and the raw frame is used up. A
  // trailing raw beat that holds only the old FCS can still be in flight.
  assign raw_last = raw_fire && beat_i.last;
  assign out_last = out_fire && out_beat_q.last;
  assign own_last = out_last && !prev_frame_q;
  assign end_o = own_last;
  assign done_o = (own_last && (raw_end_q || raw_last)) || (raw_last && out_end_q);
  assign tail_o = raw_end_q && !s1_valid_q && !c_valid_q && !spill_valid_q && out_valid_q
      && out_beat_q.last && !prev_frame_q;
  assign prev_o = prev_frame_q;
  assign first_o = s2_take && c_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_end_q <= 1'b0;
      out_end_q <= 1'b0;
      prev_frame_q <= 1'b0;
    end else if (start_i) begin
      raw_end_q <= 1'b0;
      out_end_q <= 1'b0;
      prev_frame_q <= out_valid_q && !out_fire;
    end else begin
      if (raw_last) raw_end_q <= 1'b1;
      if (own_last) out_end_q <= 1'b1;
      if (out_fire) prev_frame_q <= 1'b0;
    end
  end

  `BJ_ASSERT(EditTxStable, tx_valid_o && !tx_ready_i |=> tx_valid_o && $stable(tx_beat_o))
  `BJ_ASSERT(EditKeepContiguous, tx_valid_o |-> ((tx_beat_o.keep + 1'b1) & tx_beat_o.keep) == '0)
  `BJ_ASSERT(EditKeepFullBeforeLast, tx_valid_o && !tx_beat_o.last |-> &tx_beat_o.keep)
  `BJ_ASSERT(
      EditStartIdle,
      start_i |-> !s1_valid_q && !c_valid_q && !spill_valid_q && (!out_valid_q || out_beat_q.last))
  `BJ_ASSERT(EditShortBeatIsLast, c_valid_q && !(&c_beat_q.keep) |-> c_beat_q.last)
  `BJ_ASSERT(EditPrevIsLast, prev_frame_q |-> out_valid_q && out_beat_q.last)
  `BJ_ASSERT(EditBodyEndsWithFrame,
             raw_fire && beat_i.last && edited |-> emit ? rem_next == '0 : rem_cur == '0)
  `BJ_ASSERT(EditCtLengthKnown, raw_fire && beat_i.last && ct_q |-> len_known_q || len_fix)
  // Only a popped cut-through runt of 17 to 20 octets fits in one beat, and
  // every cut-through runt is stomped
  `BJ_ASSERT(EditOneBeatStomped, out_valid_q && out_first_q && out_beat_q.last |-> out_beat_q.err)
  `BJ_ASSERT(EditNoOfferUnderBlock, frame_o |-> !block_first_i)
  `BJ_ASSERT_KNOWN(EditValidKnown, tx_valid_o)

endmodule
