// Hit bits for aging. Each lookup side (DA, SA) has two banks of one bit per
// entry, so every writer owns a write port: lookups set bits in the bank of
// the current period while the scan reads and clears the bank of the period
// before. The banks swap at each tick, by which time the scan has cleared
// the old one. A bank word holds the way bits of 16 sets, and the write
// mask picks the bits a hit sets or a scan step clears.

`include "bj_assert.svh"

module bj_fwd_age_hits
  import bj_pkg::*;
  import bj_fwd_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Clearing after reset
    input  logic                        init_i,
    input  logic        [FDB_SET_W-1:0] init_set_i,
    // Bank of the current period
    input  logic                        parity_i,
    // Lookup hits, recorded one cycle later
    input  bj_fdb_hit_t                 da_hit_i,
    input  bj_fdb_hit_t                 sa_hit_i,
    output bj_fdb_hit_t                 da_record_o,
    output bj_fdb_hit_t                 sa_record_o,
    // Scan read, data one cycle later; the old bank's bits are cleared
    input  logic                        scan_read_i,
    input  logic        [FDB_SET_W-1:0] scan_set_i,
    output logic        [ FDB_WAYS-1:0] prev_o,
    output logic        [ FDB_WAYS-1:0] cur_o
);

  localparam int NumSides = 2;
  localparam int NumBanks = 2;
  localparam int WordW = 64;
  localparam int Lanes = WordW / FDB_WAYS;
  localparam int LaneW = $clog2(Lanes);
  localparam int Words = FDB_SETS / Lanes;
  localparam int WordAddrW = FDB_SET_W - LaneW;

  bj_fdb_hit_t [NumSides-1:0] record_q;
  logic read_parity_q;
  logic [LaneW-1:0] read_lane_q;
  logic [NumSides-1:0][NumBanks-1:0][WordW-1:0] word_data;
  logic [NumSides-1:0][NumBanks-1:0][FDB_WAYS-1:0] bit_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q <= '0;
    end else begin
      record_q[0] <= da_hit_i;
      record_q[1] <= sa_hit_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scan_read_i) begin
      read_parity_q <= parity_i;
      read_lane_q <= LaneW'(scan_set_i);
    end
  end

  // One masked RAM per side and bank
  for (genvar side = 0; side < NumSides; side++) begin : g_side
    for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
      logic is_cur;
      logic hit_write;
      logic clear_write;
      logic we;
      logic [FDB_SET_W-1:0] wset;
      logic [WordW-1:0] wmask;

      assign is_cur = parity_i == bank[0];
      assign hit_write = is_cur && record_q[side].valid;
      assign clear_write = !is_cur && scan_read_i;
      assign we = init_i || hit_write || clear_write;
      assign wset = init_i ? init_set_i : hit_write ? record_q[side].set : scan_set_i;

      // The whole word at init, the way of a hit, or every way of the set
      always_comb begin
        wmask = '0;
        if (init_i) begin
          wmask = '1;
        end else if (hit_write) begin
          wmask[{LaneW'(wset), record_q[side].way}] = 1'b1;
        end else begin
          wmask[LaneW'(wset)*FDB_WAYS+:FDB_WAYS] = '1;
        end
      end

      bj_fwd_hit_ram #(
          .DEPTH(Words),
          .WIDTH(WordW)
      ) u_bits (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .we_i   (we),
          .waddr_i(WordAddrW'(wset >> LaneW)),
          .wmask_i(wmask),
          .wdata_i({WordW{!init_i && is_cur}}),
          .re_i   (scan_read_i),
          .raddr_i(WordAddrW'(scan_set_i >> LaneW)),
          .rdata_o(word_data[side][bank])
      );

      assign bit_data[side][bank] = word_data[side][bank][read_lane_q*FDB_WAYS+:FDB_WAYS];
    end
  end

  // Merge the sides and pick the banks by the parity at the read
  always_comb begin
    prev_o = '0;
    cur_o  = '0;
    for (int side = 0; side < NumSides; side++) begin
      prev_o = prev_o | bit_data[side][!read_parity_q];
      cur_o  = cur_o | bit_data[side][read_parity_q];
    end
  end

  assign da_record_o = record_q[0];
  assign sa_record_o = record_q[1];

  `BJ_ASSERT(HitsNoScanInInit, init_i |-> !scan_read_i)
  `BJ_ASSERT_KNOWN(HitsRecordKnown, {record_q[0].valid, record_q[1].valid})
  `BJ_ASSERT_KNOWN(HitsParityKnown, parity_i)

endmodule
