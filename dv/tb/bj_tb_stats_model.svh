// Statistics counters predicted from the frames the model sees

localparam int STATS_RX_BASE = 16'h8000;
localparam int STATS_TX_BASE = 16'h9000;
localparam int STATS_CLASS_BASE = 16'hA000;
localparam int STATS_SWITCH_BASE = 16'hB000;
localparam int STATS_SGATE_BASE = 16'hB800;
localparam int STATS_FILTER_BASE = 16'hC000;
localparam int STATS_ROW_STRIDE = 16'h100;
localparam int STATS_SGATE_STRIDE = 16'h10;
localparam int STATS_FILTER_STRIDE = 16'h40;
localparam int REG_STATS_CLEAR = 16'h0034;

localparam int NUM_RX_STATS = 22;
localparam int NUM_TX_STATS = 14;
localparam int NUM_CLASS_STATS = 24;
localparam int NUM_SWITCH_STATS = 17;
localparam int NUM_FILTER_STATS = 5;
localparam int NUM_SGATE_STATS = 2;

// Counter indices within a row
localparam int RXS_FRAMES = 0;
localparam int RXS_OCTETS = 2;
localparam int RXS_CAST = 3;
localparam int RXS_SIZE = 6;
localparam int RXS_DROP = 13;
localparam int RXS_ERR = 17;
localparam int TXS_FRAMES = 0;
localparam int TXS_OCTETS = 2;
localparam int TXS_CAST = 3;
localparam int TXS_SIZE = 6;
localparam int TXS_ERR = 13;
localparam int CLS_FRAMES = 0;
localparam int CLS_OCTETS = 8;
localparam int CLS_TAIL_DROP = 16;
localparam int SWS_FDB = 12;
localparam int FLT_MATCHING = 0;
localparam int FLT_PASSING = 1;
localparam int FLT_DISCARD_GATE = 2;
localparam int FLT_DISCARD_SDU = 3;
localparam int FLT_RED = 4;
localparam int SGS_PASSED = 0;
localparam int SGS_DISCARDED = 1;

// Statistics groups, one STATS_CLEAR bit each
localparam int STATS_GROUP_RX = 0;
localparam int STATS_GROUP_TX = 1;
localparam int STATS_GROUP_CLASS = 2;
localparam int STATS_GROUP_SWITCH = 3;
localparam int STATS_GROUP_FILTER = 4;
localparam int STATS_GROUP_SGATE = 5;

// FDB events
localparam int LEARN_FIFO_DEPTH = 16;
localparam int AGE_UNIT_CYCLES = 1024;
localparam int FDB_EVT_LEARNED = 0;
localparam int FDB_EVT_MOVED = 1;
localparam int FDB_EVT_AGED = 2;
localparam int FDB_EVT_DROP_FULL = 3;
localparam int FDB_EVT_DROP_FIFO = 4;
localparam int NUM_FDB_EVENTS = 5;

// Stream filtering registers and meters
localparam int REG_PSFP_GATE_BASE = 16'h4000;
localparam int PSFP_GATE_CTRL = 0;
localparam int PSFP_GATE_OCTET_MAX = 4;
localparam int PSFP_GATE_STATUS = 8;
localparam int PSFP_GATE_OCTETS = 12;
localparam int REG_SGATE_BASE = 16'h3000;
localparam int SGATE_STRIDE = 16'h40;
localparam int SGATE_ADMIN_STATE = 4;
localparam int METER_TICK_CYCLES = 16;
localparam longint TOKEN_ONE = 64'd65536;
localparam int GATE_OCTETS_MAX = 24'hFF_FFFF;

// Interrupts, timestamps and the wider table registers
localparam int IRQ_TBL_DONE = 1 << 0;
localparam int IRQ_TBL_ERR = 1 << 1;
localparam int IRQ_LEARN_DROP = 1 << 2;
localparam int IRQ_FDB_SET_FULL = 1 << 3;
localparam int IRQ_TS_AVAIL = 1 << 4;
localparam int IRQ_TS_OVERFLOW = 1 << 5;
localparam int IRQ_GATE_CHANGE_DONE = 1 << 6;
localparam int IRQ_GATE_CONFIG_ERR = 1 << 7;
localparam int IRQ_RX_ERR = 1 << 8;
localparam int IRQ_RX_DROP = 1 << 9;
localparam int IRQ_TX_ERR = 1 << 10;
localparam int IRQ_MASK = 32'h7FF;
localparam int REG_TS_BASE = 16'h0400;
localparam int TS_STRIDE = 16'h20;
localparam int PREG_CBS_ENABLE = 8'h14;
localparam int PREG_IDLE_SLOPE = 8'hC0;
localparam int TBL_WORDS = 8;

function automatic int size_bucket(int len);
  if (len < 64) return -1;
  if (len == 64) return 0;
  if (len < 128) return 1;
  if (len < 256) return 2;
  if (len < 512) return 3;
  if (len < 1024) return 4;
  if (len <= 1518) return 5;
  return 6;
endfunction

function automatic bj_cast_e cast_of(octets_t d);
  logic [47:0] da;
  for (int i = 0; i < 6; i++) da[47-8*i-:8] = (i < d.size()) ? d[i] : 8'h00;
  if (da == 48'hFFFF_FFFF_FFFF) return CAST_BROADCAST;
  if (da[40]) return CAST_MULTICAST;
  return CAST_UNICAST;
endfunction

class bj_stats;
  longint unsigned rx[NUM_PORTS][NUM_RX_STATS];
  longint unsigned tx[NUM_PORTS][NUM_TX_STATS];
  longint unsigned cls[NUM_PORTS][NUM_CLASS_STATS];
  longint unsigned filter[NUM_FILTERS][NUM_FILTER_STATS];
  longint unsigned sgate[NUM_SGATES][NUM_SGATE_STATS];

  // Base values left by a clear under traffic are not modelled; only idle clears are used
  function void clear(logic [5:0] groups);
    if (groups[STATS_GROUP_RX]) begin
      foreach (rx[p, i]) rx[p][i] = 0;
    end
    if (groups[STATS_GROUP_TX]) foreach (tx[p, i]) tx[p][i] = 0;
    if (groups[STATS_GROUP_CLASS]) foreach (cls[p, i]) cls[p][i] = 0;
    if (groups[STATS_GROUP_FILTER]) foreach (filter[f, i]) filter[f][i] = 0;
    if (groups[STATS_GROUP_SGATE]) foreach (sgate[g, i]) sgate[g][i] = 0;
  endfunction

  // An oversize frame is stored up to the maximum length and counted with that length
  function void rx_frame(int p, int side, octets_t d, bit truncated);
    int bucket;
    int len;
    len = truncated ? MAX_FRAME_OCTETS : d.size();
    rx[p][RXS_FRAMES+side]++;
    rx[p][RXS_CAST+int'(cast_of(d))]++;
    rx[p][RXS_OCTETS] += len;
    bucket = size_bucket(len);
    if (bucket >= 0) rx[p][RXS_SIZE+bucket]++;
  endfunction

  // A frame refused at admission was counted as received at its first beat
  function void rx_refused(int p, int side, octets_t d);
    int bucket;
    rx[p][RXS_FRAMES+side]--;
    rx[p][RXS_CAST+int'(cast_of(d))]--;
    rx[p][RXS_OCTETS] -= d.size();
    bucket = size_bucket(d.size());
    if (bucket >= 0) rx[p][RXS_SIZE+bucket]--;
    rx[p][RXS_DROP+DROP_IDX_ADMISSION]++;
  endfunction

  function void rx_drop(int p, int index);
    rx[p][RXS_DROP+index]++;
  endfunction

  function void rx_error(int p, int index);
    rx[p][RXS_ERR+index]++;
  endfunction

  // A runt that cut through leaves below 64 octets and is in no size bucket
  function void tx_frame(int p, int side, octets_t d, int tclass);
    int bucket;
    tx[p][TXS_FRAMES+side]++;
    tx[p][TXS_OCTETS] += d.size();
    tx[p][TXS_CAST+int'(cast_of(d))]++;
    bucket = size_bucket(d.size());
    if (bucket >= 0) tx[p][TXS_SIZE+bucket]++;
    cls[p][CLS_FRAMES+tclass]++;
    cls[p][CLS_OCTETS+tclass] += d.size();
  endfunction

  function void psfp_result(int f, int g, bj_psfp_res_e result);
    filter[f][FLT_MATCHING]++;
    case (result)
      PSFP_PASS: begin
        filter[f][FLT_PASSING]++;
        sgate[g][SGS_PASSED]++;
      end
      PSFP_DROP_GATE: begin
        filter[f][FLT_DISCARD_GATE]++;
        sgate[g][SGS_DISCARDED]++;
      end
      PSFP_DROP_SDU: filter[f][FLT_DISCARD_SDU]++;
      PSFP_DROP_RED: begin
        filter[f][FLT_RED]++;
        sgate[g][SGS_PASSED]++;
      end
      default: ;
    endcase
  endfunction
endclass

bj_stats stats = new();
