// FDB storage in three copies of FDB_SETS sets of four ways, all written
// together by the update engine. Copy A serves the DA lookup, copy B the SA
// lookup and copy C the engine, which also keeps the aging state there. One
// row holds a whole set, so a reader sees a set either before or after an
// update, and no reader ever waits for another. Each copy is a pair of
// single-port macro arrays behind a live-value table, which keeps one read
// and one write every cycle on 2048x39 macros.

`include "bj_assert.svh"

module bj_fwd_fdb
  import bj_pkg::*;
  import bj_fwd_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Clearing after reset
    input  logic                         init_i,
    input  logic        [ FDB_SET_W-1:0] init_set_i,
    // Lookups, keys given with the data one cycle later
    input  logic                         lookup_i,
    input  logic        [ FDB_SET_W-1:0] da_set_i,
    input  logic        [ FDB_SET_W-1:0] sa_set_i,
    input  logic                         compare_i,
    input  logic        [     FID_W-1:0] fid_i,
    input  logic        [     MAC_W-1:0] da_i,
    input  logic        [     MAC_W-1:0] sa_i,
    output logic                         da_hit_o,
    output logic        [ FDB_WAY_W-1:0] da_way_o,
    output logic                         da_group_o,
    output logic        [FDB_DEST_W-1:0] da_dest_o,
    output logic                         sa_hit_o,
    output logic        [ FDB_WAY_W-1:0] sa_way_o,
    output logic                         sa_static_o,
    output logic                         sa_group_o,
    output logic        [FDB_DEST_W-1:0] sa_dest_o,
    // Update engine
    input  logic                         engine_read_i,
    input  logic        [ FDB_SET_W-1:0] engine_set_i,
    output bj_fdb_row_t                  engine_row_o,
    input  logic                         write_i,
    input  logic        [ FDB_SET_W-1:0] write_set_i,
    input  bj_fdb_row_t                  write_row_i
);

  logic                        we;
  logic        [FDB_SET_W-1:0] waddr;
  bj_fdb_row_t                 wrow;
  bj_fdb_set_t                 copy_a_data;
  bj_fdb_set_t                 copy_b_data;
  logic        [ FDB_WAYS-1:0] da_ways;
  logic        [ FDB_WAYS-1:0] sa_ways;

  assign we = init_i || write_i;
  assign waddr = init_i ? init_set_i : write_set_i;
  assign wrow = init_i ? '0 : write_row_i;

  bj_ram_lvt #(
      .DEPTH(FDB_SETS),
      .WIDTH(FDB_SET_BITS)
  ) u_copy_a (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wrow.set),
      .re_i   (lookup_i),
      .raddr_i(da_set_i),
      .rdata_o(copy_a_data)
  );

  bj_ram_lvt #(
      .DEPTH(FDB_SETS),
      .WIDTH(FDB_SET_BITS)
  ) u_copy_b (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wrow.set),
      .re_i   (lookup_i),
      .raddr_i(sa_set_i),
      .rdata_o(copy_b_data)
  );

  bj_ram_lvt #(
      .DEPTH(FDB_SETS),
      .WIDTH(FDB_ROW_BITS)
  ) u_copy_c (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wrow),
      .re_i   (engine_read_i),
      .raddr_i(engine_set_i),
      .rdata_o(engine_row_o)
  );

  // Way compare
  assign da_ways = fdb_match(copy_a_data, fid_i, da_i);
  assign sa_ways = fdb_match(copy_b_data, fid_i, sa_i);

  always_comb begin
    da_group_o  = 1'b0;
    da_dest_o   = '0;
    sa_static_o = 1'b0;
    sa_group_o  = 1'b0;
    sa_dest_o   = '0;
    for (int w = 0; w < FDB_WAYS; w++) begin
      if (da_ways[w]) begin
        da_group_o = da_group_o | copy_a_data[w].fields.group;
        da_dest_o  = da_dest_o | copy_a_data[w].fields.dest;
      end
      if (sa_ways[w]) begin
        sa_static_o = sa_static_o | copy_b_data[w].fields.is_static;
        sa_group_o  = sa_group_o | copy_b_data[w].fields.group;
        sa_dest_o   = sa_dest_o | copy_b_data[w].fields.dest;
      end
    end
  end

  assign da_hit_o = da_ways != '0;
  assign da_way_o = way_of(da_ways);
  assign sa_hit_o = sa_ways != '0;
  assign sa_way_o = way_of(sa_ways);

  `BJ_ASSERT(FdbNoAccessInInit, init_i |-> !lookup_i && !engine_read_i && !write_i)
  `BJ_ASSERT(FdbDaNoDuplicate, compare_i |-> $onehot0(da_ways))
  `BJ_ASSERT(FdbSaNoDuplicate, compare_i |-> $onehot0(sa_ways))
  `BJ_ASSERT_KNOWN(FdbWriteKnown, write_i)
  `BJ_ASSERT_KNOWN(FdbEngineReadKnown, engine_read_i)

endmodule
