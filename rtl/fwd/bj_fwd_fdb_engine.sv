// FDB update engine, the only writer of the FDB. Table commands, learn
// requests, aging scan steps and flush steps each read one set from the
// engine's own copy, decide the new set one cycle later and write all three
// copies in the cycle after that, so one operation can start every cycle.
// An operation never starts while another on the same set is in flight,
// which keeps every decision on up-to-date data and a key from being
// inserted twice.

`include "bj_assert.svh"

module bj_fwd_fdb_engine
  import bj_pkg::*;
  import bj_fwd_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          enable_i,
    // Table command, held until done
    input  logic                          cmd_valid_i,
    input  bj_tbl_op_e                    cmd_op_i,
    input  logic          [         95:0] cmd_wdata_i,
    output logic                          cmd_done_o,
    output logic                          cmd_err_o,
    output logic          [         95:0] cmd_rdata_o,
    // Learn requests from commit
    input  logic                          learn_valid_i,
    input  bj_learn_req_t                 learn_i,
    // Aging
    input  logic                          scan_start_i,
    input  logic                          parity_i,
    input  logic                          force_i,
    output logic                          scan_busy_o,
    output logic                          scan_done_o,
    output logic                          hits_read_o,
    input  logic          [ FDB_WAYS-1:0] hits_prev_i,
    input  logic          [ FDB_WAYS-1:0] hits_cur_i,
    input  bj_fdb_hit_t                   da_record_i,
    input  bj_fdb_hit_t                   sa_record_i,
    // FDB ports
    output logic                          read_o,
    output logic          [FDB_SET_W-1:0] set_o,
    input  bj_fdb_row_t                   row_i,
    output logic                          write_o,
    output logic          [FDB_SET_W-1:0] write_set_o,
    output bj_fdb_row_t                   write_row_o,
    // Ways removed by the scan write of this cycle
    output bj_fdb_removal_t               removal_o,
    // Events
    output bj_fdb_evt_t                   evt_o
);

  localparam int RemovedW = $clog2(FDB_WAYS + 1);

  typedef struct packed {
    logic                 valid;
    bj_fdb_op_e           op;
    logic [FDB_SET_W-1:0] set;
    bj_learn_req_t        learn;
    logic                 parity;
    logic                 force_hit;
    logic                 last;
  } engine_op_t;

  // Command fields
  bj_fdb_fields_t cmd_entry;
  bj_fdb_flush_t flush_sel;
  logic [FDB_SET_W-1:0] cmd_set;
  logic cmd_single;
  logic cmd_flush;
  logic cmd_started_q;

  assign cmd_entry = cmd_wdata_i[FDB_FIELDS_W-1:0];
  assign flush_sel.fid = cmd_wdata_i[FLUSH_FID_LSB+:FID_W];
  assign flush_sel.port = cmd_wdata_i[FLUSH_PORT_LSB+:PORT_W];
  assign flush_sel.by_fid = cmd_wdata_i[FLUSH_BY_FID_BIT];
  assign flush_sel.by_port = cmd_wdata_i[FLUSH_BY_PORT_BIT];
  assign flush_sel.with_static = cmd_wdata_i[FLUSH_STATIC_BIT];
  assign cmd_set = fdb_set_of(cmd_entry.fid, cmd_entry.mac);
  assign cmd_single = enable_i && cmd_valid_i && !cmd_started_q && cmd_op_i != TBL_OP_FLUSH;
  assign cmd_flush = enable_i && cmd_valid_i && !cmd_started_q && cmd_op_i == TBL_OP_FLUSH;

  // Learn FIFO
  logic learn_push;
  logic learn_in_ready;
  logic learn_valid;
  logic learn_pop;
  bj_learn_item_t learn_in;
  bj_learn_item_t learn_head;
  logic fifo_drop_q;

  assign learn_in.set = fdb_set_of(learn_i.fid, learn_i.mac);
  assign learn_in.req = learn_i;
  // A request that finds the FIFO full is dropped, not held
  assign learn_push   = learn_valid_i && learn_in_ready;

  bj_fifo #(
      .WIDTH($bits(bj_learn_item_t)),
      .DEPTH(LEARN_FIFO_DEPTH)
  ) u_learn_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (learn_push),
      .in_ready_o (learn_in_ready),
      .in_data_i  (learn_in),
      .out_valid_o(learn_valid),
      .out_ready_i(learn_pop),
      .out_data_o (learn_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fifo_drop_q <= 1'b0;
    else fifo_drop_q <= learn_valid_i && !learn_in_ready;
  end

  // Stages in flight
  engine_op_t e0_op;
  engine_op_t e1_q;
  logic e2_valid_q;
  bj_fdb_op_e e2_op_q;
  logic [FDB_SET_W-1:0] e2_set_q;
  logic e2_last_q;

  function automatic logic in_flight(input logic [FDB_SET_W-1:0] set);
    return (e1_q.valid && e1_q.set == set) || (e2_valid_q && e2_set_q == set);
  endfunction

  // Walkers
  logic scan_active_q;
  logic [FDB_SET_W-1:0] scan_set_q;
  logic flush_active_q;
  logic [FDB_SET_W-1:0] flush_set_q;
  logic walk_valid;
  logic [FDB_SET_W-1:0] walk_set;
  logic walk_is_flush;

  assign walk_is_flush = flush_active_q;
  assign walk_valid = enable_i && (flush_active_q || scan_active_q);
  assign walk_set = flush_active_q ? flush_set_q : scan_set_q;

  // Issue: a table command first, then learns and walk steps take turns
  logic single_ok;
  logic walk_ok;
  logic learn_ok;
  logic pick_single;
  logic pick_walk;
  logic pick_learn;
  logic learn_turn_q;

  assign single_ok = cmd_single && !in_flight(cmd_set);
  assign walk_ok = walk_valid && !in_flight(walk_set);
  assign learn_ok = enable_i && learn_valid && !in_flight(learn_head.set);
  assign pick_single = single_ok;
  assign pick_learn = !single_ok && learn_ok && (learn_turn_q || !walk_ok);
  assign pick_walk = !single_ok && walk_ok && !pick_learn;
  assign learn_pop = pick_learn;

  always_comb begin
    e0_op = '0;
    e0_op.valid = pick_single || pick_learn || pick_walk;
    e0_op.parity = parity_i;
    e0_op.force_hit = force_i;
    e0_op.learn = learn_head.req;
    if (pick_single) begin
      e0_op.set = cmd_set;
      case (cmd_op_i)
        TBL_OP_WRITE: e0_op.op = FDB_OP_WRITE;
        TBL_OP_DELETE: e0_op.op = FDB_OP_DELETE;
        default: e0_op.op = FDB_OP_READ;
      endcase
    end else if (pick_learn) begin
      e0_op.set = learn_head.set;
      e0_op.op  = FDB_OP_LEARN;
    end else begin
      e0_op.set  = walk_set;
      e0_op.op   = walk_is_flush ? FDB_OP_FLUSH : FDB_OP_SCAN;
      e0_op.last = walk_set == FDB_SET_W'(FDB_SETS - 1);
    end
  end

  assign read_o = e0_op.valid;
  assign set_o = e0_op.set;
  assign hits_read_o = pick_walk && !walk_is_flush;
  assign scan_busy_o = scan_active_q;
  assign scan_done_o = pick_walk && !walk_is_flush && e0_op.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      learn_turn_q   <= 1'b0;
      scan_active_q  <= 1'b0;
      scan_set_q     <= '0;
      flush_active_q <= 1'b0;
      flush_set_q    <= '0;
      cmd_started_q  <= 1'b0;
    end else begin
      if (pick_learn) learn_turn_q <= 1'b0;
      else if (pick_walk) learn_turn_q <= 1'b1;

      if (scan_start_i) begin
        scan_active_q <= 1'b1;
        scan_set_q    <= '0;
      end else if (pick_walk && !walk_is_flush) begin
        scan_set_q <= scan_set_q + 1'b1;
        if (e0_op.last) scan_active_q <= 1'b0;
      end

      if (cmd_flush) begin
        flush_active_q <= 1'b1;
        flush_set_q    <= '0;
      end else if (pick_walk && walk_is_flush) begin
        flush_set_q <= flush_set_q + 1'b1;
        if (e0_op.last) flush_active_q <= 1'b0;
      end

      if (cmd_done_o) cmd_started_q <= 1'b0;
      else if (pick_single || cmd_flush) cmd_started_q <= 1'b1;
    end
  end

  // Hits recorded while the set is read count for the scan
  function automatic logic [FDB_WAYS-1:0] record_ways(input bj_fdb_hit_t da, input bj_fdb_hit_t sa,
                                                      input logic [FDB_SET_W-1:0] set);
    logic [FDB_WAYS-1:0] ways;
    ways = '0;
    if (da.valid && da.set == set) ways[da.way] = 1'b1;
    if (sa.valid && sa.set == set) ways[sa.way] = 1'b1;
    return ways;
  endfunction

  logic [FDB_WAYS-1:0] snoop_q;

  always_ff @(posedge clk_i) begin
    snoop_q <= record_ways(da_record_i, sa_record_i, e0_op.set);
  end

  // Stage 1: decide
  bj_fdb_row_t row;
  bj_fdb_row_t next_row;
  logic [FID_W-1:0] key_fid;
  logic [MAC_W-1:0] key_mac;
  logic [FDB_WAYS-1:0] hit;
  logic [FDB_WAYS-1:0] free_first;
  logic [FDB_WAYS-1:0] e1_records;
  logic [FDB_WAYS-1:0] used;
  logic [FDB_WAYS-1:0] removed;
  logic [FDB_WAY_W-1:0] hit_way;
  logic [FDB_WAY_W-1:0] free_way;
  logic found;
  logic has_free;
  bj_fdb_fields_t found_entry;
  bj_fdb_age_t fresh_age;
  bj_fdb_fields_t learned_entry;
  logic e1_write;
  logic e1_err;
  logic [95:0] e1_rdata;
  bj_fdb_evt_t e1_evt;

  assign row = row_i;
  assign key_fid = e1_q.op == FDB_OP_LEARN ? e1_q.learn.fid : cmd_entry.fid;
  assign key_mac = e1_q.op == FDB_OP_LEARN ? e1_q.learn.mac : cmd_entry.mac;
  assign hit = fdb_match(row.set, key_fid, key_mac);
  assign found = hit != '0;
  assign hit_way = way_of(hit);
  assign found_entry = row.set[hit_way].fields;
  assign e1_records = record_ways(da_record_i, sa_record_i, e1_q.set);
  assign used = hits_prev_i | hits_cur_i | snoop_q | e1_records | {FDB_WAYS{e1_q.force_hit}};

  always_comb begin
    free_first = '0;
    for (int w = FDB_WAYS - 1; w >= 0; w--) begin
      if (!row.set[w].valid) free_first = FDB_WAYS'(1) << w;
    end
  end

  assign has_free = free_first != '0;
  assign free_way = way_of(free_first);

  always_comb begin
    fresh_age = '0;
    fresh_age.fresh = 1'b1;
    fresh_age.born = e1_q.parity;
    learned_entry = '0;
    learned_entry.fid = e1_q.learn.fid;
    learned_entry.mac = e1_q.learn.mac;
    learned_entry.dest = FDB_DEST_W'(e1_q.learn.port);
  end

  always_comb begin
    next_row = row;
    removed  = '0;
    e1_write = 1'b0;
    e1_err   = 1'b0;
    e1_rdata = '0;
    e1_evt   = '0;
    case (e1_q.op)
      FDB_OP_READ: begin
        e1_rdata[TBL_SET_LSB+:FDB_SET_W] = e1_q.set;
        if (found) begin
          e1_rdata[FDB_FIELDS_W-1:0] = found_entry;
          e1_rdata[TBL_FOUND_BIT] = 1'b1;
          e1_rdata[TBL_WAY_LSB+:FDB_WAY_W] = hit_way;
        end
      end
      FDB_OP_WRITE: begin
        e1_write = found || has_free;
        if (found) begin
          next_row.set[hit_way] = {1'b1, cmd_entry};
          next_row.age[hit_way] = fresh_age;
        end else if (has_free) begin
          next_row.set[free_way] = {1'b1, cmd_entry};
          next_row.age[free_way] = fresh_age;
        end else begin
          e1_err = 1'b1;
        end
      end
      FDB_OP_DELETE: begin
        e1_write = found;
        if (found) next_row.set[hit_way] = '0;
        else e1_err = 1'b1;
      end
      FDB_OP_LEARN: begin
        if (found) begin
          // Static and group entries belong to software
          if (!found_entry.is_static && !found_entry.group) begin
            e1_write = 1'b1;
            next_row.age[hit_way] = fresh_age;
            if (found_entry.dest != FDB_DEST_W'(e1_q.learn.port)) begin
              next_row.set[hit_way].fields.dest = FDB_DEST_W'(e1_q.learn.port);
              e1_evt.moved = 1'b1;
            end
          end
        end else if (has_free) begin
          e1_write = 1'b1;
          next_row.set[free_way] = {1'b1, learned_entry};
          next_row.age[free_way] = fresh_age;
          e1_evt.learned = 1'b1;
        end else begin
          e1_evt.learn_drop_full = 1'b1;
        end
      end
      FDB_OP_SCAN: begin
        for (int w = 0; w < FDB_WAYS; w++) begin
          if (row.set[w].valid && !row.set[w].fields.is_static) begin
            if (row.age[w].fresh && row.age[w].born == e1_q.parity) begin
              // Written in this period, which counts as a use
            end else if (row.age[w].fresh || used[w]) begin
              if (row.age[w] != '0) e1_write = 1'b1;
              next_row.age[w] = '0;
            end else if (row.age[w].idle) begin
              e1_write = 1'b1;
              next_row.set[w] = '0;
              next_row.age[w] = '0;
              removed[w] = 1'b1;
            end else begin
              e1_write = 1'b1;
              next_row.age[w].idle = 1'b1;
            end
          end
        end
      end
      FDB_OP_FLUSH: begin
        for (int w = 0; w < FDB_WAYS; w++) begin
          if (row.set[w].valid && (flush_sel.with_static || !row.set[w].fields.is_static) &&
              (!flush_sel.by_fid || row.set[w].fields.fid == flush_sel.fid) &&
              (!flush_sel.by_port || (!row.set[w].fields.group &&
                                      row.set[w].fields.dest == FDB_DEST_W'(flush_sel.port)))) begin
            e1_write = 1'b1;
            next_row.set[w] = '0;
            next_row.age[w] = '0;
            removed[w] = 1'b1;
          end
        end
      end
      default: ;
    endcase
  end

  // Stage 2: write
  bj_fdb_row_t e2_row_q;
  logic e2_write_q;
  logic e2_err_q;
  logic [95:0] e2_rdata_q;
  bj_fdb_evt_t e2_evt_q;
  logic [RemovedW-1:0] e2_removed_q;
  logic [FDB_WAYS-1:0] e2_removed_ways_q;
  logic [FDB_ENTRIES_W-1:0] flush_count_q;
  logic [FDB_ENTRIES_W-1:0] aged_pending_q;
  logic [RemovedW-1:0] removed_count;

  always_comb begin
    removed_count = '0;
    for (int w = 0; w < FDB_WAYS; w++) removed_count = removed_count + RemovedW'(removed[w]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_q <= '0;
      e2_valid_q <= 1'b0;
      e2_write_q <= 1'b0;
      e2_evt_q <= '0;
    end else begin
      e1_q <= e0_op;
      e2_valid_q <= e1_q.valid;
      e2_write_q <= e1_q.valid && e1_write;
      e2_evt_q <= e1_q.valid ? e1_evt : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    e2_op_q <= e1_q.op;
    e2_set_q <= e1_q.set;
    e2_last_q <= e1_q.last;
    e2_row_q <= next_row;
    e2_err_q <= e1_err;
    e2_rdata_q <= e1_rdata;
    e2_removed_q <= removed_count;
    e2_removed_ways_q <= removed;
  end

  assign write_o = e2_write_q;
  assign write_set_o = e2_set_q;
  assign write_row_o = e2_row_q;

  always_comb begin
    removal_o.valid = e2_write_q && e2_op_q == FDB_OP_SCAN && e2_removed_ways_q != '0;
    removal_o.set = e2_set_q;
    removal_o.ways = e2_removed_ways_q;
  end

  // Command completion; a flush ends with its last step
  logic e2_single;
  logic e2_flush_last;
  logic [FDB_ENTRIES_W-1:0] flush_total;

  assign e2_single = e2_valid_q &&
      (e2_op_q == FDB_OP_READ || e2_op_q == FDB_OP_WRITE || e2_op_q == FDB_OP_DELETE);
  assign e2_flush_last = e2_valid_q && e2_op_q == FDB_OP_FLUSH && e2_last_q;
  assign flush_total = flush_count_q + FDB_ENTRIES_W'(e2_removed_q);
  assign cmd_done_o = e2_single || e2_flush_last;
  assign cmd_err_o = e2_single && e2_err_q;

  always_comb begin
    cmd_rdata_o = '0;
    if (e2_single) cmd_rdata_o = e2_rdata_q;
    else if (e2_flush_last) cmd_rdata_o[15:0] = 16'(flush_total);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_count_q  <= '0;
      aged_pending_q <= '0;
    end else begin
      if (cmd_flush || e2_flush_last) flush_count_q <= '0;
      else if (e2_valid_q && e2_op_q == FDB_OP_FLUSH) flush_count_q <= flush_total;

      // Several entries of a set can age out at once, one pulse goes out each cycle
      aged_pending_q <= aged_pending_q - FDB_ENTRIES_W'(aged_pending_q != '0) +
          ((e2_valid_q && e2_op_q == FDB_OP_SCAN) ? FDB_ENTRIES_W'(e2_removed_q) : '0);
    end
  end

  // Events
  always_comb begin
    evt_o = e2_evt_q;
    evt_o.learn_drop_fifo = fifo_drop_q;
    evt_o.aged = aged_pending_q != '0;
  end

  `BJ_ASSERT(EngineCmdHeld, cmd_valid_i && !cmd_done_o |=> cmd_valid_i && $stable(cmd_wdata_i))
  `BJ_ASSERT(EngineDoneOnlyWithCmd, cmd_done_o |-> cmd_valid_i && cmd_started_q)
  `BJ_ASSERT(EngineOneIssue, $onehot0({pick_single, pick_learn, pick_walk}))
  `BJ_ASSERT(EngineNoSetTwiceInFlight, e0_op.valid |-> !in_flight(e0_op.set))
  `BJ_ASSERT(EngineHitOneHot, e1_q.valid |-> $onehot0(hit))
  `BJ_ASSERT(EngineScanNotStartedTwice, scan_start_i |-> !scan_active_q)
  `BJ_ASSERT(EngineNoWriteBeforeInit, !enable_i |-> !e0_op.valid)
  `BJ_ASSERT(EngineAgedInRange, aged_pending_q <= FDB_ENTRIES_W'(FDB_SETS * FDB_WAYS))
  `BJ_ASSERT_KNOWN(EngineWriteKnown, write_o)
  `BJ_ASSERT_KNOWN(EngineIssueKnown, e0_op.valid)
  `BJ_COVER(EngineLearnWaitsForSet, enable_i && learn_valid && !learn_ok)
  `BJ_COVER(EngineLearnAndScan, e1_q.valid && e1_q.op == FDB_OP_LEARN && scan_active_q)

  // No key twice in a set after an update
  for (genvar i = 0; i < FDB_WAYS; i++) begin : g_dup_i
    for (genvar j = i + 1; j < FDB_WAYS; j++) begin : g_dup_j
      `BJ_ASSERT(EngineNoDuplicateKey,
                 write_o |-> !(write_row_o.set[i].valid && write_row_o.set[j].valid &&
                               write_row_o.set[i].fields.fid == write_row_o.set[j].fields.fid &&
                               write_row_o.set[i].fields.mac == write_row_o.set[j].fields.mac))
    end
  end

endmodule
