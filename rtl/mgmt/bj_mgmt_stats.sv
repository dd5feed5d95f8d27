// Statistics counters in SRAM

`include "bj_assert.svh"

// Event inputs are registered once and turned into per-row increments of six
// counter groups, each with its own RAM and read-modify-write pipeline. The
// receive, transmit, class and switch groups merge their events in per-row
// accumulators, and the filter and gate groups take one filtering outcome per
// cycle straight into their pipelines. A counter read is queued to its group
// as a zero-increment operation and answered about five cycles later. A read
// of the filter or gate group needs a cycle without an outcome, and when none
// comes for a while it asks commit for one.
module bj_mgmt_stats
  import bj_pkg::*;
  import bj_mgmt_pkg::*;
(
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // Register port
    input  logic                                               wr_en_i,
    input  logic            [AXIL_ADDR_W-1:2]                  wr_word_i,
    input  logic            [           31:0]                  wr_data_i,
    input  logic            [            3:0]                  wr_strb_i,
    output logic                                               wr_hit_o,
    output logic                                               wr_err_o,
    input  logic                                               rd_en_i,
    input  logic            [AXIL_ADDR_W-1:2]                  rd_word_i,
    output logic                                               rd_hit_o,
    output logic                                               rd_wait_o,
    output logic                                               rd_ack_o,
    output logic            [           31:0]                  rd_ack_data_o,
    // Events
    input  bj_rx_stat_t     [NUM_STREAMS-1:0]                  rx_stat_i,
    input  bj_tx_stat_t     [NUM_STREAMS-1:0]                  tx_stat_i,
    input  bj_commit_stat_t                                    commit_stat_i,
    input  logic            [  NUM_PORTS-1:0][NUM_CLASSES-1:0] tail_drop_i,
    input  bj_psfp_stat_t                                      psfp_stat_i,
    input  bj_fdb_evt_t                                        fdb_evt_i,
    // Interrupt sources, one cycle after the event
    output logic                                               rx_err_o,
    output logic                                               rx_drop_o,
    output logic                                               tx_err_o,
    output logic                                               learn_drop_o,
    output logic                                               fdb_set_full_o,
    // One cycle in which commit takes no frame, for a filter or gate read
    output logic                                               psfp_gap_o
);

  typedef logic [AXIL_ADDR_W-1:2] word_t;
  typedef logic [AXIL_ADDR_W-1:0] addr_t;
  typedef logic [STAT_INC_W-1:0] inc_t;

  localparam word_t WordClear = word_t'(16'h0034 >> 2);
  localparam int FilterRowW = $clog2(NUM_FILTERS);
  localparam int SgateRowW = $clog2(NUM_SGATES);
  localparam int PortRowW = $clog2(NUM_PORTS);
  localparam int SwRowW = $clog2(NUM_SW_COUNTERS);

  // Read decode
  typedef struct packed {
    logic         hit;
    logic         high;
    bj_stat_sel_t sel;
  } stat_dec_t;

  function automatic stat_dec_t decode(input word_t word);
    addr_t addr;
    stat_dec_t dec;
    int port;
    int off;
    addr = {word, 2'b00};
    dec = '0;
    dec.high = addr[2];
    port = int'(addr[11:8]);
    off = int'(addr[7:0]);
    if (addr[15]) begin
      unique case (addr[14:12])
        3'd0: begin
          dec.sel = '{group: STAT_RX, row: STAT_ROW_W'(port), field: STAT_FIELD_W'(addr[7:3])};
          dec.hit = port < NUM_PORTS && int'(addr[7:3]) < NUM_RX_COUNTERS;
        end
        3'd1: begin
          dec.sel = '{group: STAT_TX, row: STAT_ROW_W'(port), field: STAT_FIELD_W'(addr[7:3])};
          dec.hit = port < NUM_PORTS && int'(addr[7:3]) < NUM_TX_COUNTERS;
        end
        3'd2: begin
          dec.sel = '{group: STAT_CLASS, row: STAT_ROW_W'(port), field: STAT_FIELD_W'(addr[7:3])};
          dec.hit = port < NUM_PORTS && int'(addr[7:3]) < NUM_CLASS_COUNTERS;
        end
        3'd3: begin
          if (!addr[11]) begin
            dec.sel = '{group: STAT_SWITCH, row: STAT_ROW_W'(addr[10:3]), field: '0};
            dec.hit = int'(addr[10:3]) < NUM_SW_COUNTERS;
          end else begin
            dec.sel = '{
                group: STAT_SGATE,
                row: STAT_ROW_W'(addr[9:4]),
                field: STAT_FIELD_W'(addr[3])
            };
            dec.hit = !addr[10];
          end
        end
        default: begin
          dec.sel = '{
              group: STAT_FILTER,
              row: STAT_ROW_W'(addr[13:6]),
              field: STAT_FIELD_W'(addr[5:3])
          };
          dec.hit = int'(addr[5:3]) < NUM_FILTER_COUNTERS;
        end
      endcase
    end else if (addr[15:12] == 4'h1 && port < NUM_PORTS) begin
      // Older counter addresses in the port block read the low word
      dec.high = 1'b0;
      dec.sel.row = STAT_ROW_W'(port);
      if (off >= 'h60 && off < 'h80) begin
        dec.hit = 1'b1;
        dec.sel.group = STAT_CLASS;
        dec.sel.field = STAT_FIELD_W'(CLASS_TAIL_DROP + int'(addr[4:2]));
      end else if (off >= 'h80 && off < 'h88) begin
        dec.hit = 1'b1;
        dec.sel.group = STAT_RX;
        dec.sel.field = STAT_FIELD_W'(RX_FRAMES_EXP + int'(addr[2]));
      end else if (off >= 'h88 && off < 'h90) begin
        dec.hit = 1'b1;
        dec.sel.group = STAT_TX;
        dec.sel.field = STAT_FIELD_W'(TX_FRAMES_EXP + int'(addr[2]));
      end else if (off >= 'h90 && off < 'hB4) begin
        dec.hit = 1'b1;
        dec.sel.group = STAT_RX;
        dec.sel.field = STAT_FIELD_W'(RX_DROP_ADMISSION + ((off - 'h90) >> 2));
      end
    end else if (addr[15:12] == 4'h0) begin
      if (addr[11:0] >= 12'h100 && addr[11:0] < 12'h100 + 12'(4 * NUM_DROP_CAUSES)) begin
        dec.hit  = 1'b1;
        dec.high = 1'b0;
        dec.sel  = '{group: STAT_SWITCH, row: STAT_ROW_W'(addr[5:2]), field: '0};
      end
    end
    return dec;
  endfunction

  function automatic logic [NUM_SIZE_BUCKETS-1:0] size_bucket(input logic [LEN_W-1:0] len);
    logic [NUM_SIZE_BUCKETS-1:0] bucket;
    bucket = '0;
    if (len == LEN_W'(64)) bucket[0] = 1'b1;
    else if (len >= LEN_W'(65) && len <= LEN_W'(127)) bucket[1] = 1'b1;
    else if (len >= LEN_W'(128) && len <= LEN_W'(255)) bucket[2] = 1'b1;
    else if (len >= LEN_W'(256) && len <= LEN_W'(511)) bucket[3] = 1'b1;
    else if (len >= LEN_W'(512) && len <= LEN_W'(1023)) bucket[4] = 1'b1;
    else if (len >= LEN_W'(1024) && len <= LEN_W'(1518)) bucket[5] = 1'b1;
    else if (len >= LEN_W'(1519)) bucket[6] = 1'b1;
    return bucket;
  endfunction

  // Octet sum of the two sides of a port. A ripple-carry adder is a third
  // of the cells of a prefix adder and has time enough in this stage.
  function automatic inc_t octet_add(input inc_t total, input logic [LEN_W-1:0] octets);
    inc_t sum;
    inc_t addend;
    logic carry;

    addend = inc_t'(octets);
    carry = 1'b0;
    for (int b = 0; b < STAT_INC_W; b++) begin
      sum[b] = total[b] ^ addend[b] ^ carry;
      carry = (total[b] & addend[b]) | (carry & (total[b] ^ addend[b]));
    end
    return sum;
  endfunction

  // Registered events
  bj_rx_stat_t [NUM_STREAMS-1:0] rx_q;
  bj_tx_stat_t [NUM_STREAMS-1:0] tx_q;
  bj_commit_stat_t commit_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] tail_drop_q;
  bj_psfp_stat_t psfp_q;
  bj_fdb_evt_t fdb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_q <= '0;
      tx_q <= '0;
      commit_q <= '0;
      tail_drop_q <= '0;
      psfp_q <= '0;
      fdb_q <= '0;
    end else begin
      rx_q <= rx_stat_i;
      tx_q <= tx_stat_i;
      commit_q <= commit_stat_i;
      tail_drop_q <= tail_drop_i;
      psfp_q <= psfp_stat_i;
      fdb_q <= fdb_evt_i;
    end
  end

  // Octets per port, each port in a block of its own to keep the unrolled
  // adders within the elaboration limit
  inc_t rx_octets[NUM_PORTS];
  inc_t tx_octets[NUM_PORTS];
  inc_t class_octets[NUM_PORTS][NUM_CLASSES];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_octets
    inc_t rx_sum;
    inc_t tx_sum;
    inc_t [NUM_CLASSES-1:0] class_sum;

    always_comb begin
      rx_sum = '0;
      tx_sum = '0;
      class_sum = '0;
      for (int side = 0; side < NUM_SIDES; side++) begin
        logic [LEN_W-1:0] rx_len;
        logic [LEN_W-1:0] tx_len;
        rx_len = rx_q[NUM_SIDES*p+side].len & {LEN_W{rx_q[NUM_SIDES*p+side].frame}};
        tx_len = tx_q[NUM_SIDES*p+side].len & {LEN_W{tx_q[NUM_SIDES*p+side].frame}};
        rx_sum = octet_add(rx_sum, rx_len);
        tx_sum = octet_add(tx_sum, tx_len);
        for (int c = 0; c < NUM_CLASSES; c++) begin
          logic in_class;
          in_class = tx_q[NUM_SIDES*p+side].tclass == CLASS_W'(c);
          class_sum[c] = octet_add(class_sum[c], tx_len & {LEN_W{in_class}});
        end
      end
    end

    assign rx_octets[p] = rx_sum;
    assign tx_octets[p] = tx_sum;
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      assign class_octets[p][c] = class_sum[c];
    end
  end

  // Increments per row
  logic [NUM_PORTS-1:0][NUM_RX_COUNTERS-1:0][STAT_INC_W-1:0] rx_event;
  logic [NUM_PORTS-1:0][NUM_TX_COUNTERS-1:0][STAT_INC_W-1:0] tx_event;
  logic [NUM_PORTS-1:0][NUM_CLASS_COUNTERS-1:0][STAT_INC_W-1:0] class_event;
  logic [NUM_SW_COUNTERS-1:0][0:0][STAT_INC_W-1:0] sw_event;
  logic [NUM_FILTER_COUNTERS-1:0][STAT_INC_W-1:0] filter_incr;
  logic [NUM_SGATE_COUNTERS-1:0][STAT_INC_W-1:0] sgate_incr;

  always_comb begin
    rx_event = '0;
    tx_event = '0;
    class_event = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int side = 0; side < NUM_SIDES; side++) begin
        bj_rx_stat_t rx;
        bj_tx_stat_t tx;
        logic [NUM_SIZE_BUCKETS-1:0] bucket;
        rx = rx_q[NUM_SIDES*p+side];
        tx = tx_q[NUM_SIDES*p+side];

        // Every field adds a narrow term per stream at a fixed index. A field
        // picked by the cast or class, or a sum under an if, would cost a
        // mux over the whole increment width for each stream.
        bucket = size_bucket(rx.len);
        rx_event[p][RX_FRAMES_EXP+side] += inc_t'(rx.frame);
        for (int k = 0; k <= int'(CAST_BROADCAST); k++) begin
          rx_event[p][RX_UNICAST+k] += inc_t'(rx.frame && int'(rx.cast) == k);
        end
        for (int b = 0; b < NUM_SIZE_BUCKETS; b++) begin
          rx_event[p][RX_SIZE_64+b] += inc_t'(rx.frame && bucket[b]);
        end
        rx_event[p][RX_DROP_ADMISSION] += inc_t'(rx.drop_admission);
        rx_event[p][RX_DROP_COMMIT_FULL] += inc_t'(rx.drop_commit_full);
        rx_event[p][RX_DROP_PORT_DOWN] += inc_t'(rx.drop_port_down);
        rx_event[p][RX_DROP_SHORT] += inc_t'(rx.drop_short);
        rx_event[p][RX_ERR_TUSER] += inc_t'(rx.err_tuser);
        rx_event[p][RX_ERR_FCS] += inc_t'(rx.err_fcs);
        rx_event[p][RX_ERR_RUNT] += inc_t'(rx.err_runt);
        rx_event[p][RX_ERR_OVERSIZE] += inc_t'(rx.err_oversize);
        rx_event[p][RX_ERR_TRUNC] += inc_t'(rx.err_trunc);

        // Transmit
        bucket = size_bucket(tx.len);
        tx_event[p][TX_FRAMES_EXP+side] += inc_t'(tx.frame);
        for (int k = 0; k <= int'(CAST_BROADCAST); k++) begin
          tx_event[p][TX_UNICAST+k] += inc_t'(tx.frame && int'(tx.cast) == k);
        end
        for (int b = 0; b < NUM_SIZE_BUCKETS; b++) begin
          tx_event[p][TX_SIZE_64+b] += inc_t'(tx.frame && bucket[b]);
        end
        tx_event[p][TX_ERR] += inc_t'(tx.frame && tx.err);
        for (int c = 0; c < NUM_CLASSES; c++) begin
          logic in_class;
          in_class = tx.frame && tx.tclass == CLASS_W'(c);
          class_event[p][CLASS_FRAMES+c] += inc_t'(in_class);
        end
      end
      rx_event[p][RX_OCTETS] = rx_octets[p];
      tx_event[p][TX_OCTETS] = tx_octets[p];
      for (int c = 0; c < NUM_CLASSES; c++) begin
        class_event[p][CLASS_OCTETS+c] = class_octets[p][c];
        class_event[p][CLASS_TAIL_DROP+c] = inc_t'(tail_drop_q[p][c]);
      end
    end

    // Switch
    sw_event = '0;
    if (commit_q.valid) begin
      if (commit_q.enqueued) sw_event[SW_COMMIT+int'(DROP_NONE)] = inc_t'(1);
      else if (int'(commit_q.drop) < NUM_DROP_CAUSES)
        sw_event[SW_COMMIT+int'(commit_q.drop)] = inc_t'(1);
    end
    sw_event[SW_FDB_LEARNED] = inc_t'(fdb_q.learned);
    sw_event[SW_FDB_MOVED] = inc_t'(fdb_q.moved);
    sw_event[SW_FDB_AGED] = inc_t'(fdb_q.aged);
    sw_event[SW_FDB_DROP_FULL] = inc_t'(fdb_q.learn_drop_full);
    sw_event[SW_FDB_DROP_FIFO] = inc_t'(fdb_q.learn_drop_fifo);

    // Filtering
    filter_incr = '0;
    filter_incr[FILTER_MATCHING] = inc_t'(1);
    filter_incr[FILTER_PASSING] = inc_t'(psfp_q.result == PSFP_PASS);
    filter_incr[FILTER_DISCARD_GATE] = inc_t'(psfp_q.result == PSFP_DROP_GATE);
    filter_incr[FILTER_DISCARD_SDU] = inc_t'(psfp_q.result == PSFP_DROP_SDU);
    filter_incr[FILTER_RED] = inc_t'(psfp_q.result == PSFP_DROP_RED);
    sgate_incr = '0;
    sgate_incr[SGATE_PASSED] = inc_t'(psfp_q.result inside {PSFP_PASS, PSFP_DROP_RED});
    sgate_incr[SGATE_DISCARDED] = inc_t'(psfp_q.result == PSFP_DROP_GATE);
  end

  // Interrupt sources
  always_comb begin
    rx_err_o  = 1'b0;
    rx_drop_o = 1'b0;
    tx_err_o  = 1'b0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      rx_err_o |= rx_q[s].err_tuser || rx_q[s].err_fcs || rx_q[s].err_runt ||
          rx_q[s].err_oversize || rx_q[s].err_trunc;
      rx_drop_o |= rx_q[s].drop_admission || rx_q[s].drop_commit_full ||
          rx_q[s].drop_port_down || rx_q[s].drop_short;
      tx_err_o |= tx_q[s].frame && tx_q[s].err;
    end
    learn_drop_o   = fdb_q.learn_drop_fifo;
    fdb_set_full_o = fdb_q.learn_drop_full;
  end

  // Clear command
  logic [NUM_STAT_GROUPS-1:0] clear;
  logic unused_wr_data;

  assign unused_wr_data = ^{wr_data_i[31:NUM_STAT_GROUPS], wr_strb_i[3:1]};

  always_comb begin
    wr_hit_o = wr_word_i == WordClear || decode(wr_word_i).hit;
    wr_err_o = wr_word_i != WordClear;
    clear = '0;
    if (wr_en_i && wr_word_i == WordClear && wr_strb_i[0]) clear = wr_data_i[NUM_STAT_GROUPS-1:0];
  end

  // Read request, held until its group takes it
  logic req_valid_q;
  logic req_high_q;
  bj_stat_sel_t req_sel_q;
  logic busy_q;
  stat_dec_t rd_dec;
  logic [NUM_STAT_GROUPS-1:0] issue;

  assign rd_dec = decode(rd_word_i);
  assign rd_hit_o = rd_dec.hit || rd_word_i == WordClear;
  assign rd_wait_o = rd_dec.hit;

  // Groups
  logic [NUM_STAT_GROUPS-1:0] grp_rd_valid;
  logic [NUM_STAT_GROUPS-1:0][STAT_W-1:0] grp_rd_value;
  logic [NUM_STAT_GROUPS-1:0] want;

  always_comb begin
    for (int g = 0; g < NUM_STAT_GROUPS; g++) want[g] = req_valid_q && int'(req_sel_q.group) == g;
  end

  // Receive, transmit and class groups: one row per port
  logic rx_upd_valid;
  logic [PortRowW-1:0] rx_upd_row;
  logic [NUM_RX_COUNTERS-1:0][STAT_INC_W-1:0] rx_upd_incr;
  logic [NUM_RX_COUNTERS-1:0][STAT_W-1:0] rx_value;
  logic tx_upd_valid;
  logic [PortRowW-1:0] tx_upd_row;
  logic [NUM_TX_COUNTERS-1:0][STAT_INC_W-1:0] tx_upd_incr;
  logic [NUM_TX_COUNTERS-1:0][STAT_W-1:0] tx_value;
  logic class_upd_valid;
  logic [PortRowW-1:0] class_upd_row;
  logic [NUM_CLASS_COUNTERS-1:0][STAT_INC_W-1:0] class_upd_incr;
  logic [NUM_CLASS_COUNTERS-1:0][STAT_W-1:0] class_value;
  logic sw_upd_valid;
  logic [SwRowW-1:0] sw_upd_row;
  logic [0:0][STAT_INC_W-1:0] sw_upd_incr;
  logic [0:0][STAT_W-1:0] sw_value;
  logic [NUM_FILTER_COUNTERS-1:0][STAT_W-1:0] filter_value;
  logic [NUM_SGATE_COUNTERS-1:0][STAT_W-1:0] sgate_value;

  localparam logic [NUM_RX_COUNTERS-1:0] RxWide = NUM_RX_COUNTERS'(1) << RX_OCTETS;
  localparam logic [NUM_TX_COUNTERS-1:0] TxWide = NUM_TX_COUNTERS'(1) << TX_OCTETS;
  localparam logic [NUM_CLASS_COUNTERS-1:0] ClassWide =
      NUM_CLASS_COUNTERS'({NUM_CLASSES{1'b1}}) << CLASS_OCTETS;

  assign issue[STAT_RX] = want[STAT_RX];
  assign issue[STAT_TX] = want[STAT_TX];
  assign issue[STAT_CLASS] = want[STAT_CLASS];
  assign issue[STAT_SWITCH] = want[STAT_SWITCH];

  // The filter and gate pipelines take an outcome in every cycle it arrives,
  // so a read there waits for a cycle without one
  assign issue[STAT_FILTER] = want[STAT_FILTER] && !psfp_q.valid;
  assign issue[STAT_SGATE] = want[STAT_SGATE] && !psfp_q.valid;

  // Outcomes can come in every cycle while commit has frames queued. After
  // PSFP_GAP_WAIT cycles of waiting we hold commit for one cycle, which gives
  // a cycle without an outcome PSFP_GAP_DELAY cycles later. A read that finds
  // a free cycle by itself costs commit nothing.
  localparam int GapWaitW = $clog2(PSFP_GAP_WAIT + PSFP_GAP_DELAY + 2);

  logic psfp_read_waits;
  logic [GapWaitW-1:0] gap_wait_q;
  logic gap_q;

  assign psfp_read_waits = (want[STAT_FILTER] && !issue[STAT_FILTER]) ||
      (want[STAT_SGATE] && !issue[STAT_SGATE]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_wait_q <= '0;
      gap_q <= 1'b0;
    end else begin
      gap_wait_q <= psfp_read_waits ? gap_wait_q + 1'b1 : '0;
      gap_q <= psfp_read_waits && gap_wait_q == GapWaitW'(PSFP_GAP_WAIT - 1);
    end
  end

  assign psfp_gap_o = gap_q;

  bj_mgmt_stat_merge #(
      .ROWS  (NUM_PORTS),
      .FIELDS(NUM_RX_COUNTERS),
      .WIDE  (RxWide)
  ) u_rx_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear[STAT_RX]),
      .event_i    (rx_event),
      .hold_i     (issue[STAT_RX]),
      .upd_valid_o(rx_upd_valid),
      .upd_row_o  (rx_upd_row),
      .upd_incr_o (rx_upd_incr)
  );

  bj_mgmt_stat_ram #(
      .ROWS  (NUM_PORTS),
      .FIELDS(NUM_RX_COUNTERS),
      .WIDE  (RxWide)
  ) u_rx_ram (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear[STAT_RX]),
      .op_valid_i(rx_upd_valid || issue[STAT_RX]),
      .op_read_i (issue[STAT_RX]),
      .op_row_i  (issue[STAT_RX] ? PortRowW'(req_sel_q.row) : rx_upd_row),
      .op_incr_i (issue[STAT_RX] ? '0 : rx_upd_incr),
      .rd_valid_o(grp_rd_valid[STAT_RX]),
      .rd_value_o(rx_value)
  );

  bj_mgmt_stat_merge #(
      .ROWS  (NUM_PORTS),
      .FIELDS(NUM_TX_COUNTERS),
      .WIDE  (TxWide)
  ) u_tx_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear[STAT_TX]),
      .event_i    (tx_event),
      .hold_i     (issue[STAT_TX]),
      .upd_valid_o(tx_upd_valid),
      .upd_row_o  (tx_upd_row),
      .upd_incr_o (tx_upd_incr)
  );

  bj_mgmt_stat_ram #(
      .ROWS  (NUM_PORTS),
      .FIELDS(NUM_TX_COUNTERS),
      .WIDE  (TxWide)
  ) u_tx_ram (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear[STAT_TX]),
      .op_valid_i(tx_upd_valid || issue[STAT_TX]),
      .op_read_i (issue[STAT_TX]),
      .op_row_i  (issue[STAT_TX] ? PortRowW'(req_sel_q.row) : tx_upd_row),
      .op_incr_i (issue[STAT_TX] ? '0 : tx_upd_incr),
      .rd_valid_o(grp_rd_valid[STAT_TX]),
      .rd_value_o(tx_value)
  );

  bj_mgmt_stat_merge #(
      .ROWS  (NUM_PORTS),
      .FIELDS(NUM_CLASS_COUNTERS),
      .WIDE  (ClassWide)
  ) u_class_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear[STAT_CLASS]),
      .event_i    (class_event),
      .hold_i     (issue[STAT_CLASS]),
      .upd_valid_o(class_upd_valid),
      .upd_row_o  (class_upd_row),
      .upd_incr_o (class_upd_incr)
  );

  bj_mgmt_stat_ram #(
      .ROWS  (NUM_PORTS),
      .FIELDS(NUM_CLASS_COUNTERS),
      .WIDE  (ClassWide)
  ) u_class_ram (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear[STAT_CLASS]),
      .op_valid_i(class_upd_valid || issue[STAT_CLASS]),
      .op_read_i (issue[STAT_CLASS]),
      .op_row_i  (issue[STAT_CLASS] ? PortRowW'(req_sel_q.row) : class_upd_row),
      .op_incr_i (issue[STAT_CLASS] ? '0 : class_upd_incr),
      .rd_valid_o(grp_rd_valid[STAT_CLASS]),
      .rd_value_o(class_value)
  );

  // Switch group: one counter per row
  bj_mgmt_stat_merge #(
      .ROWS  (NUM_SW_COUNTERS),
      .FIELDS(1)
  ) u_sw_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear[STAT_SWITCH]),
      .event_i    (sw_event),
      .hold_i     (issue[STAT_SWITCH]),
      .upd_valid_o(sw_upd_valid),
      .upd_row_o  (sw_upd_row),
      .upd_incr_o (sw_upd_incr)
  );

  bj_mgmt_stat_ram #(
      .ROWS  (NUM_SW_COUNTERS),
      .FIELDS(1)
  ) u_sw_ram (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear[STAT_SWITCH]),
      .op_valid_i(sw_upd_valid || issue[STAT_SWITCH]),
      .op_read_i (issue[STAT_SWITCH]),
      .op_row_i  (issue[STAT_SWITCH] ? SwRowW'(req_sel_q.row) : sw_upd_row),
      .op_incr_i (issue[STAT_SWITCH] ? '0 : sw_upd_incr),
      .rd_valid_o(grp_rd_valid[STAT_SWITCH]),
      .rd_value_o(sw_value)
  );

  // Filter and gate groups
  logic sgate_event;

  assign sgate_event = psfp_q.valid && sgate_incr != '0;

  bj_mgmt_stat_ram #(
      .ROWS  (NUM_FILTERS),
      .FIELDS(NUM_FILTER_COUNTERS)
  ) u_filter_ram (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear[STAT_FILTER]),
      .op_valid_i(psfp_q.valid || issue[STAT_FILTER]),
      .op_read_i (issue[STAT_FILTER]),
      .op_row_i  (issue[STAT_FILTER] ? FilterRowW'(req_sel_q.row) : psfp_q.filter),
      .op_incr_i (issue[STAT_FILTER] ? '0 : filter_incr),
      .rd_valid_o(grp_rd_valid[STAT_FILTER]),
      .rd_value_o(filter_value)
  );

  bj_mgmt_stat_ram #(
      .ROWS  (NUM_SGATES),
      .FIELDS(NUM_SGATE_COUNTERS)
  ) u_sgate_ram (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear[STAT_SGATE]),
      .op_valid_i(sgate_event || issue[STAT_SGATE]),
      .op_read_i (issue[STAT_SGATE]),
      .op_row_i  (issue[STAT_SGATE] ? SgateRowW'(req_sel_q.row) : psfp_q.sgate),
      .op_incr_i (issue[STAT_SGATE] ? '0 : sgate_incr),
      .rd_valid_o(grp_rd_valid[STAT_SGATE]),
      .rd_value_o(sgate_value)
  );

  // Field select of the group that answered
  logic [STAT_FIELD_W-1:0] field_q;

  always_comb begin
    grp_rd_value[STAT_RX] = rx_value[field_q];
    grp_rd_value[STAT_TX] = tx_value[field_q];
    grp_rd_value[STAT_CLASS] = class_value[field_q];
    grp_rd_value[STAT_SWITCH] = sw_value[0];
    grp_rd_value[STAT_FILTER] = filter_value[field_q];
    grp_rd_value[STAT_SGATE] = sgate_value[field_q[0]];
  end

  // Read sequence and snapshot
  logic rd_done;
  logic [STAT_W-1:0] rd_value;
  logic snap_valid_q;
  bj_stat_sel_t snap_sel_q;
  logic [31:0] snap_high_q;
  logic ack_q;
  logic [31:0] ack_data_q;

  always_comb begin
    rd_done  = grp_rd_valid != '0;
    rd_value = '0;
    for (int g = 0; g < NUM_STAT_GROUPS; g++) if (grp_rd_valid[g]) rd_value = grp_rd_value[g];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_high_q <= 1'b0;
      req_sel_q <= '0;
      busy_q <= 1'b0;
      field_q <= '0;
      snap_valid_q <= 1'b0;
      snap_sel_q <= '0;
      snap_high_q <= '0;
      ack_q <= 1'b0;
      ack_data_q <= '0;
    end else begin
      ack_q <= 1'b0;
      if (rd_en_i && rd_dec.hit) begin
        req_valid_q <= 1'b1;
        req_high_q <= rd_dec.high;
        req_sel_q <= rd_dec.sel;
        field_q <= rd_dec.sel.field;
        busy_q <= 1'b1;
      end
      if (issue != '0) req_valid_q <= 1'b0;
      if (rd_done) begin
        busy_q <= 1'b0;
        ack_q  <= 1'b1;
        if (!req_high_q) begin
          ack_data_q   <= rd_value[31:0];
          snap_valid_q <= 1'b1;
          snap_sel_q   <= req_sel_q;
          snap_high_q  <= rd_value[STAT_W-1:32];
        end else if (snap_valid_q && snap_sel_q == req_sel_q) begin
          ack_data_q <= snap_high_q;
        end else begin
          ack_data_q <= rd_value[STAT_W-1:32];
        end
      end
    end
  end

  assign rd_ack_o = ack_q;
  assign rd_ack_data_o = ack_data_q;

  // Assertions
  `BJ_ASSERT(one_read_at_a_time, rd_en_i && rd_dec.hit |-> !busy_q)
  `BJ_ASSERT(one_group_answers, $onehot0(grp_rd_valid))
  `BJ_ASSERT(answer_only_when_busy, rd_done |-> busy_q && !req_valid_q)
  `BJ_ASSERT(issue_only_one, $onehot0(issue))
  `BJ_ASSERT(psfp_read_bounded, gap_wait_q <= GapWaitW'(PSFP_GAP_WAIT + PSFP_GAP_DELAY))
  `BJ_ASSERT(psfp_filter_in_range, psfp_stat_i.valid |-> int'(psfp_stat_i.filter) < NUM_FILTERS)
  `BJ_ASSERT_KNOWN(psfp_valid_known, psfp_stat_i.valid)
  `BJ_ASSERT_KNOWN(commit_valid_known, commit_stat_i.valid)
  `BJ_ASSERT_KNOWN(rx_stat_known, rx_stat_i)
  `BJ_ASSERT_KNOWN(fdb_evt_known, fdb_evt_i)

endmodule
