// FDB update engine. It runs one table command at a time as a
// read-modify-write of a whole set: it reads the set through copy A in a
// cycle without a DA lookup, compares the key with all four ways and writes
// the new set to both copies at once. It is the only writer of the FDB, so
// nothing can change the set between its read and its write and a key is
// never inserted twice.

`include "bj_assert.svh"

module bj_fwd_fdb_engine
  import bj_pkg::*;
  import bj_fwd_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Table command, held until done
    input  logic                           cmd_valid_i,
    input  bj_tbl_op_e                     cmd_op_i,
    input  bj_fdb_fields_t                 cmd_entry_i,
    output logic                           cmd_done_o,
    output logic                           cmd_err_o,
    output logic           [         95:0] cmd_rdata_o,
    output logic                           hold_o,
    // FDB ports
    input  logic                           lookup_i,
    output logic                           read_o,
    output logic           [FDB_SET_W-1:0] set_o,
    input  bj_fdb_set_t                    set_data_i,
    output logic                           write_o,
    output bj_fdb_set_t                    write_data_o
);

  typedef enum logic [1:0] {
    ENGINE_IDLE,
    ENGINE_SLOT,
    ENGINE_COMPARE,
    ENGINE_UPDATE
  } engine_state_e;

  engine_state_e state_d;
  engine_state_e state_q;
  logic [FDB_SET_W-1:0] set_q;
  bj_fdb_set_t set_data_q;
  logic [FDB_WAYS-1:0] hit_q;
  logic [FDB_WAYS-1:0] free_q;
  logic [FDB_WAYS-1:0] hit;
  logic [FDB_WAYS-1:0] free_first;
  logic [FDB_WAY_W-1:0] hit_way;
  logic [FDB_WAY_W-1:0] free_way;
  logic found;
  logic has_free;
  bj_fdb_entry_t new_entry;
  bj_fdb_set_t next_set;

  // Read slot
  assign read_o = state_q == ENGINE_SLOT && !lookup_i;
  assign hold_o = cmd_valid_i && (state_q == ENGINE_IDLE || state_q == ENGINE_SLOT);

  always_comb begin
    state_d = state_q;
    case (state_q)
      ENGINE_IDLE: if (cmd_valid_i) state_d = ENGINE_SLOT;
      ENGINE_SLOT: if (read_o) state_d = ENGINE_COMPARE;
      ENGINE_COMPARE: state_d = ENGINE_UPDATE;
      default: state_d = ENGINE_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) state_q <= ENGINE_IDLE;
    else state_q <= state_d;
  end

  // Way compare
  assign hit = fdb_match(set_data_i, cmd_entry_i.fid, cmd_entry_i.mac);

  always_comb begin
    free_first = '0;
    for (int w = FDB_WAYS - 1; w >= 0; w--) begin
      if (!set_data_i[w].valid) free_first = FDB_WAYS'(1) << w;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ENGINE_IDLE) set_q <= fdb_set_of(cmd_entry_i.fid, cmd_entry_i.mac);
    if (state_q == ENGINE_COMPARE) begin
      set_data_q <= set_data_i;
      hit_q <= hit;
      free_q <= free_first;
    end
  end

  // Update
  assign found = hit_q != '0;
  assign has_free = free_q != '0;
  assign hit_way = way_of(hit_q);
  assign free_way = way_of(free_q);
  assign new_entry = {1'b1, cmd_entry_i};

  always_comb begin
    next_set = set_data_q;
    write_o = 1'b0;
    cmd_err_o = 1'b0;
    cmd_rdata_o = '0;
    if (state_q == ENGINE_UPDATE) begin
      case (cmd_op_i)
        TBL_OP_WRITE: begin
          if (found) begin
            next_set[hit_way] = new_entry;
            write_o = 1'b1;
          end else if (has_free) begin
            next_set[free_way] = new_entry;
            write_o = 1'b1;
          end else begin
            cmd_err_o = 1'b1;
          end
        end
        TBL_OP_DELETE: begin
          if (found) begin
            next_set[hit_way] = '0;
            write_o = 1'b1;
          end else begin
            cmd_err_o = 1'b1;
          end
        end
        default: begin
          cmd_rdata_o[TBL_SET_LSB+:FDB_SET_W] = set_q;
          if (found) begin
            cmd_rdata_o[FDB_FIELDS_W-1:0] = set_data_q[hit_way].fields;
            cmd_rdata_o[TBL_FOUND_BIT] = 1'b1;
            cmd_rdata_o[TBL_WAY_LSB+:FDB_WAY_W] = hit_way;
          end
        end
      endcase
    end
  end

  assign cmd_done_o = state_q == ENGINE_UPDATE;
  assign set_o = set_q;
  assign write_data_o = next_set;

  `BJ_ASSERT(EngineCmdHeld, cmd_valid_i && !cmd_done_o |=> cmd_valid_i && $stable(cmd_entry_i))
  `BJ_ASSERT(EngineDoneOnlyWithCmd, cmd_done_o |-> cmd_valid_i)
  `BJ_ASSERT(EngineHitOneHot, state_q == ENGINE_UPDATE |-> $onehot0(hit_q))
  `BJ_ASSERT(EngineReadInFreeSlot, read_o |-> !lookup_i)
  `BJ_ASSERT_KNOWN(EngineStateKnown, state_q)

  // No key twice in a set after an update
  for (genvar i = 0; i < FDB_WAYS; i++) begin : g_dup_i
    for (genvar j = i + 1; j < FDB_WAYS; j++) begin : g_dup_j
      `BJ_ASSERT(EngineNoDuplicateKey,
                 write_o |-> !(next_set[i].valid && next_set[j].valid &&
                               next_set[i].fields.fid == next_set[j].fields.fid &&
                               next_set[i].fields.mac == next_set[j].fields.mac))
    end
  end

endmodule
