// Stream identification: 256 entries in flops, compared with every header's
// tuple at once, lowest index winning. An entry is kept in its compared form,
// a set of matching values for each pair of tuple bits plus the EtherType key
// and care bit, which is built once when the entry is written. Table reads
// come from a copy of the whole entry in a RAM, which also holds the masks
// and mode as written.

`include "bj_assert.svh"

module bj_psfp_sid
  import bj_pkg::*;
  import bj_psfp_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Clearing of the read copy after reset
    input  logic                             init_i,
    input  logic          [   SID_IDX_W-1:0] init_addr_i,
    // Lookup, result four cycles later
    input  logic                             look_valid_i,
    input  bj_sid_key_t                      look_key_i,
    output logic                             hit_valid_o,
    output logic                             hit_o,
    output logic          [SID_HANDLE_W-1:0] handle_o,
    // Table access, read data one cycle after the read
    input  logic                             write_i,
    input  logic                             read_i,
    input  logic          [   SID_IDX_W-1:0] index_i,
    input  bj_sid_entry_t                    wdata_i,
    output bj_sid_entry_t                    rdata_o
);

  localparam int PairValues = 4;

  // Compared form of a written entry. DA plus VID mode is a fixed mask.
  logic [SID_PAIR_BITS-1:0] write_care_bits;
  logic [SID_PAIR_BITS-1:0] write_key_bits;
  bj_sid_match_t write_match;

  always_comb begin
    bj_sid_key_t key;
    key = wdata_i.key;
    if (wdata_i.mode) begin
      write_care_bits = {wdata_i.tagged_care, {PCP_W{1'b0}}, {VID_W{1'b1}}, {MAC_W{1'b0}},
                         {MAC_W{1'b1}}};
      write_match.etype_care = 1'b0;
    end else begin
      write_care_bits = {wdata_i.tagged_care, wdata_i.pcp_mask, wdata_i.vid_mask, wdata_i.sa_mask,
                         wdata_i.da_mask};
      write_match.etype_care = wdata_i.etype_care;
    end
    write_key_bits = {key.is_tagged, key.pcp, key.vid, key.sa, key.da};
    write_match.etype = key.etype;

    for (int p = 0; p < SID_PAIRS; p++) begin
      for (int v = 0; v < PairValues; v++) begin
        write_match.pair_set[p][v] =
            (!write_care_bits[2*p] || write_key_bits[2*p] == v[0]) &&
            (!write_care_bits[2*p+1] || write_key_bits[2*p+1] == v[1]);
      end
    end
  end

  // Write, one cycle after the command. The entry enables are registered as
  // a pair of one-hot and inverted one-hot words, so that each entry bit
  // loads through one AND-OR cell rather than a mux and a gate.
  logic [NUM_STREAM_IDS-1:0] load_q;
  logic [NUM_STREAM_IDS-1:0] keep_q;
  logic load_valid_q;
  bj_sid_match_t load_match_q;
  logic [SID_HANDLE_W-1:0] load_handle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= '0;
      keep_q <= '1;
    end else begin
      for (int i = 0; i < NUM_STREAM_IDS; i++) begin
        load_q[i] <= write_i && index_i == SID_IDX_W'(i);
        keep_q[i] <= !(write_i && index_i == SID_IDX_W'(i));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    load_valid_q  <= wdata_i.valid;
    load_match_q  <= write_match;
    load_handle_q <= wdata_i.handle;
  end

  // Entries. The handle is loaded one cycle after the rest, because it is
  // read one stage after the compare, so a lookup sees the whole old entry
  // or the whole new one.
  logic [NUM_STREAM_IDS-1:0] valid_q;
  bj_sid_match_t [NUM_STREAM_IDS-1:0] match_set_q;
  logic [NUM_STREAM_IDS-1:0][SID_HANDLE_W-1:0] handle_q;
  logic [NUM_STREAM_IDS-1:0] handle_load_q;
  logic [NUM_STREAM_IDS-1:0] handle_keep_q;
  logic [SID_HANDLE_W-1:0] handle_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      handle_load_q <= '0;
      handle_keep_q <= '1;
    end else begin
      for (int i = 0; i < NUM_STREAM_IDS; i++) begin
        if (load_q[i]) valid_q[i] <= load_valid_q;
      end
      handle_load_q <= load_q;
      handle_keep_q <= keep_q;
    end
  end

  // Compared form and handle need no reset, because a clear valid bit hides
  // them
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NUM_STREAM_IDS; i++) begin
      match_set_q[i] <= (match_set_q[i] & {$bits(bj_sid_match_t){keep_q[i]}}) |
          (load_match_q & {$bits(bj_sid_match_t){load_q[i]}});
      handle_q[i] <= (handle_q[i] & {SID_HANDLE_W{handle_keep_q[i]}}) |
          (handle_data_q & {SID_HANDLE_W{handle_load_q[i]}});
    end
    handle_data_q <= load_handle_q;
  end

  // Read copy
  bj_sid_entry_t copy_wdata;

  always_comb begin
    copy_wdata = init_i ? '0 : wdata_i;
    copy_wdata.reserved = '0;
  end

  bj_ram_sp #(
      .DEPTH(NUM_STREAM_IDS),
      .WIDTH($bits(bj_sid_entry_t))
  ) u_copy (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (init_i || write_i || read_i),
      .we_i   (init_i || write_i),
      .addr_i (init_i ? init_addr_i : index_i),
      .wdata_i(copy_wdata),
      .rdata_o(rdata_o)
  );

  // Lookup key, each pair of bits decoded to one of four values
  logic key_valid_q;
  logic [SID_PAIRS-1:0][PairValues-1:0] look_pair_q;
  logic [ETYPE_W-1:0] look_etype_q;

  always_ff @(posedge clk_i) begin
    logic [SID_PAIR_BITS-1:0] bits;
    bits = {look_key_i.is_tagged, look_key_i.pcp, look_key_i.vid, look_key_i.sa, look_key_i.da};
    for (int p = 0; p < SID_PAIRS; p++) look_pair_q[p] <= PairValues'(1) << bits[2*p+:2];
    look_etype_q <= look_key_i.etype;
  end

  // Compare
  logic [NUM_STREAM_IDS-1:0] match;
  logic [NUM_STREAM_IDS-1:0] match_q;
  logic match_valid_q;

  for (genvar i = 0; i < NUM_STREAM_IDS; i++) begin : g_entry
    logic [SID_PAIRS-1:0] pair_match;

    always_comb begin
      for (int p = 0; p < SID_PAIRS; p++) begin
        pair_match[p] = |(match_set_q[i].pair_set[p] & look_pair_q[p]);
      end
    end

    assign match[i] = valid_q[i] && &pair_match &&
        !(match_set_q[i].etype_care && match_set_q[i].etype != look_etype_q);
  end

  always_ff @(posedge clk_i) begin
    match_q <= match;
  end

  // First hit of each group
  logic [SID_GROUPS-1:0] group_hit;
  logic [SID_GROUPS-1:0][SID_HANDLE_W-1:0] group_handle;
  logic [SID_GROUPS-1:0] group_hit_q;
  logic [SID_GROUPS-1:0][SID_HANDLE_W-1:0] group_handle_q;
  logic group_valid_q;

  always_comb begin
    for (int g = 0; g < SID_GROUPS; g++) begin
      group_hit[g] = 1'b0;
      group_handle[g] = '0;
      for (int k = SID_GROUP - 1; k >= 0; k--) begin
        if (match_q[g*SID_GROUP+k]) begin
          group_hit[g] = 1'b1;
          group_handle[g] = handle_q[g*SID_GROUP+k];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    group_hit_q <= group_hit;
    group_handle_q <= group_handle;
  end

  // First group
  logic hit;
  logic [SID_HANDLE_W-1:0] handle;
  logic out_valid_q;
  logic out_hit_q;
  logic [SID_HANDLE_W-1:0] out_handle_q;

  always_comb begin
    hit = 1'b0;
    handle = '0;
    for (int g = SID_GROUPS - 1; g >= 0; g--) begin
      if (group_hit_q[g]) begin
        hit = 1'b1;
        handle = group_handle_q[g];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    out_hit_q <= hit;
    out_handle_q <= handle;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_valid_q   <= 1'b0;
      match_valid_q <= 1'b0;
      group_valid_q <= 1'b0;
      out_valid_q   <= 1'b0;
    end else begin
      key_valid_q   <= look_valid_i;
      match_valid_q <= key_valid_q;
      group_valid_q <= match_valid_q;
      out_valid_q   <= group_valid_q;
    end
  end

  assign hit_valid_o = out_valid_q;
  assign hit_o = out_valid_q && out_hit_q;
  assign handle_o = out_handle_q;

  `BJ_ASSERT(SidOneAccess, !(write_i && read_i))
  `BJ_ASSERT(SidNoAccessInInit, init_i |-> !write_i && !read_i)
  `BJ_ASSERT(SidOneLoad, $onehot0(load_q))
  `BJ_ASSERT(SidKeepIsNotLoad, keep_q == ~load_q)
  `BJ_ASSERT(SidHandleKeepIsNotLoad, handle_keep_q == ~handle_load_q)
  `BJ_ASSERT_KNOWN(SidHitKnown, hit_o)
  `BJ_ASSERT(SidHandleKnown, hit_o |-> !$isunknown(handle_o))

endmodule
