// Stream identification, filters, stream gates and flow meters in the reference model

logic [255:0] sid_tbl[NUM_STREAM_IDS];
logic [255:0] filter_tbl[NUM_FILTERS];
logic [255:0] meter_tbl[NUM_METERS];

// Meter state in 2^-16 octets, and the tick of the last update
longint meter_tc[NUM_METERS];
longint meter_te[NUM_METERS];
longint meter_last[NUM_METERS];
bit meter_red[NUM_METERS];

// Extra cycles from a frame's first beat to its commit, for the meter tick
int meter_commit_delay;

// Meters whose outcome the tests only count, and what they left undecided
bit meter_loose[NUM_METERS];
bit filter_loose[NUM_FILTERS];
int loose_commits;
bit frame_loose;

// Gate octets of the current interval
int unsigned gate_octets[NUM_SGATES];

// Metered yellow on the last frame, and the copies that left tagged with DEI set for it
bit frame_yellow;
int yellow_marked;

// Outcome of the last identified frame, for the tests
int last_filter;
bj_psfp_res_e last_result;

function void psfp_reset();
  foreach (sid_tbl[i]) sid_tbl[i] = '0;
  foreach (filter_tbl[i]) filter_tbl[i] = '0;
  foreach (meter_tbl[i]) begin
    meter_tbl[i] = '0;
    meter_tc[i] = 0;
    meter_te[i] = 0;
    meter_last[i] = 0;
    meter_red[i] = 0;
  end
  foreach (gate_octets[g]) gate_octets[g] = 0;
  foreach (meter_loose[m]) meter_loose[m] = 0;
  foreach (filter_loose[f]) filter_loose[f] = 0;
  loose_commits = 0;
  frame_yellow = 0;
  yellow_marked = 0;
  meter_commit_delay = 40;
  last_filter = -1;
endfunction

function logic [31:0] psfp_gate_reg(int g, int off);
  int addr;
  addr = REG_PSFP_GATE_BASE + 16 * g + off;
  return regs.exists(addr) ? regs[addr] : 0;
endfunction

// Admin state of a stream gate whose list is not running
function logic [4:0] sgate_state(int g);
  int addr;
  addr = REG_SGATE_BASE + SGATE_STRIDE * g + SGATE_ADMIN_STATE;
  return regs.exists(addr) ? regs[addr][4:0] : 5'h1;
endfunction

// Header tuple of a frame; returns 0 for a frame too short to carry one. Octets past the end
// of a short frame read as zero, which only matters for a 17-octet tagged frame.
function bit psfp_tuple(bj_frame f, output logic [47:0] da, output logic [47:0] sa,
                        output logic [11:0] vid, output logic [2:0] pcp,
                        output logic [15:0] etype, output bit is_vid_tagged);
  octets_t d;
  int kind;
  int p;
  d = f.data;
  p = f.port;
  if (d.size() < 14) return 0;
  for (int i = 0; i < 6; i++) begin
    da[47-8*i-:8] = d[i];
    sa[47-8*i-:8] = d[6+i];
  end
  kind = 0;
  if (is_tagged(d)) kind = ({d[14][3:0], d[15]} == 0) ? 1 : 2;
  is_vid_tagged = kind == 2;
  vid = is_vid_tagged ? {d[14][3:0], d[15]} : 12'(port_reg(p, PREG_VLAN));
  pcp = (kind != 0) ? d[14][7:5] : 3'(port_reg(p, PREG_VLAN) >> 12);
  etype = (kind == 0) ? {d[12], d[13]} : {d[16], (d.size() > 17) ? d[17] : 8'h00};
  return 1;
endfunction

function int stream_handle(bj_frame f);
  logic [47:0] da;
  logic [47:0] sa;
  logic [11:0] vid;
  logic [2:0] pcp;
  logic [15:0] etype;
  bit is_vid_tagged;
  if (!psfp_tuple(f, da, sa, vid, pcp, etype, is_vid_tagged)) return -1;
  for (int i = 0; i < NUM_STREAM_IDS; i++) begin
    logic [255:0] e;
    bit hit;
    e = sid_tbl[i];
    if (!e[255]) continue;
    if (e[249]) begin
      hit = e[47:0] == da && e[107:96] == vid;
    end else begin
      hit = ((e[47:0] ^ da) & e[175:128]) == 0 && ((e[95:48] ^ sa) & e[223:176]) == 0 &&
          ((e[107:96] ^ vid) & e[235:224]) == 0 && ((e[110:108] ^ pcp) & e[238:236]) == 0;
      if (e[239] && e[126:111] != etype) hit = 0;
    end
    if (e[240] && e[127] != is_vid_tagged) hit = 0;
    if (hit) return int'(e[248:241]);
  end
  return -1;
endfunction

// Filter of a frame, or -1 when the frame is not filtered. An identified frame never falls
// back to a wildcard filter, and an unidentified one takes the lowest enabled wildcard filter
// of its tuple's PCP.
function int psfp_filter_of(bj_frame f);
  int handle;
  logic [47:0] da;
  logic [47:0] sa;
  logic [11:0] vid;
  logic [2:0] pcp;
  logic [15:0] etype;
  bit is_vid_tagged;
  handle = stream_handle(f);
  if (handle >= 0) return (filter_tbl[handle][31] && !filter_tbl[handle][32]) ? handle : -1;
  if (!psfp_tuple(f, da, sa, vid, pcp, etype, is_vid_tagged)) return -1;
  for (int i = 0; i < NUM_FILTERS; i++)
    if (filter_tbl[i][31] && filter_tbl[i][32] && filter_tbl[i][35:33] == pcp) return i;
  return -1;
endfunction

function void psfp_report(int flt, bj_psfp_res_e result);
  last_filter = flt;
  last_result = result;
  stats.psfp_result(flt, int'(filter_tbl[flt][19:14]), result);
endfunction

// A filtered frame with a receive error gives a result of other
function void psfp_errored(bj_frame f);
  int flt;
  if (f.port == MGMT_PORT && f.sb.directed) return;
  if (is_trap(f.data)) return;
  flt = psfp_filter_of(f);
  if (flt >= 0) psfp_report(flt, PSFP_DROP_OTHER);
endfunction

function bit is_trap(octets_t d);
  return d.size() >= 6 && d[0] == 8'h01 && d[1] == 8'h80 && d[2] == 8'hC2 && d[3] == 8'h00 &&
      d[4] == 8'h00 && d[5][7:4] == 4'h0;
endfunction

// A filtered frame that stream filtering could still discard at its end record is stored:
// a meter, oversize blocking, a blocked filter, a gate octet limit, closing on an invalid
// frame, or a gate already closed by either rule
function bit psfp_ct_hold(int flt);
  logic [255:0] fe;
  int g;
  fe = filter_tbl[flt];
  g = int'(fe[19:14]);
  return fe[20] || fe[29] || fe[30] ||
      (psfp_gate_reg(g, PSFP_GATE_OCTET_MAX) & GATE_OCTETS_MAX) != 0 ||
      psfp_gate_reg(g, PSFP_GATE_CTRL)[0] || psfp_gate_reg(g, PSFP_GATE_STATUS)[1:0] != 0;
endfunction

// Checks at commit for a frame with a destination; returns the drop cause or DROP_NONE and
// the queue class after an IPV
function bj_drop_e psfp_commit(int flt, bj_frame f, inout int qclass);
  logic [255:0] fe;
  int g;
  int len;
  logic [4:0] state;
  logic [31:0] gctrl;
  logic [31:0] limit;
  fe = filter_tbl[flt];
  g = int'(fe[19:14]);
  len = f.data.size();
  frame_yellow = 0;

  // Size, where an oversize frame blocks a filter with BLOCK_OVERSIZE, then gate and closures
  if (fe[30] || fe[13:0] != 0 && len > int'(fe[13:0])) begin
    if (fe[29]) filter_tbl[flt][30] = 1'b1;
    psfp_report(flt, PSFP_DROP_SDU);
    return DROP_MAX_SDU;
  end
  state = sgate_state(g);
  gctrl = psfp_gate_reg(g, PSFP_GATE_CTRL);
  if (!state[0] || psfp_gate_reg(g, PSFP_GATE_STATUS)[1:0] != 0) begin
    if (!state[0] && gctrl[0])
      regs[REG_PSFP_GATE_BASE+16*g+PSFP_GATE_STATUS] = psfp_gate_reg(g, PSFP_GATE_STATUS) | 1;
    psfp_report(flt, PSFP_DROP_GATE);
    return DROP_STREAM_GATE;
  end
  limit = psfp_gate_reg(g, PSFP_GATE_OCTET_MAX) & GATE_OCTETS_MAX;
  if (limit != 0 && longint'(gate_octets[g]) + len > limit) begin
    if (gctrl[1])
      regs[REG_PSFP_GATE_BASE+16*g+PSFP_GATE_STATUS] = psfp_gate_reg(g, PSFP_GATE_STATUS) | 2;
    psfp_report(flt, PSFP_DROP_GATE);
    return DROP_STREAM_GATE;
  end
  gate_octets[g] += len;
  if (gate_octets[g] > GATE_OCTETS_MAX) gate_octets[g] = GATE_OCTETS_MAX;

  // Meter
  frame_loose = 0;
  if (fe[20] && meter_loose[fe[28:21]]) begin
    stats.filter[flt][FLT_MATCHING]++;
    stats.sgate[g][SGS_PASSED]++;
    filter_loose[flt] = 1;
    loose_commits++;
    frame_loose = 1;
    if (state[1]) qclass = int'(state[4:2]);
    return DROP_NONE;
  end
  if (fe[20] && !meter_pass(int'(fe[28:21]), f)) begin
    psfp_report(flt, PSFP_DROP_RED);
    return DROP_METER;
  end
  if (state[1]) qclass = int'(state[4:2]);
  psfp_report(flt, PSFP_PASS);
  return DROP_NONE;
endfunction

function bit meter_pass(int m, bj_frame f);
  logic [255:0] me;
  longint t;
  longint dt;
  longint c;
  longint over;
  longint cap_c;
  longint cap_e;
  longint need;
  bit yellow_in;
  me = meter_tbl[m];
  cap_c = longint'(me[47:24]) * TOKEN_ONE;
  cap_e = longint'(me[95:72]) * TOKEN_ONE;
  t = (cycle + meter_commit_delay + f.data.size() / KEEP_W) / METER_TICK_CYCLES;
  dt = t - meter_last[m];
  if (dt < 0) dt = 0;
  c = meter_tc[m] + dt * longint'(me[23:0]);
  meter_tc[m] = (c < cap_c) ? c : cap_c;
  over = c - meter_tc[m];
  meter_te[m] += dt * longint'(me[71:48]) + (me[96] ? over : 0);
  if (meter_te[m] > cap_e) meter_te[m] = cap_e;
  meter_last[m] = t;
  if (meter_red[m]) return 0;
  need = longint'(f.data.size()) * TOKEN_ONE;
  yellow_in = me[97] && is_tagged(f.data) && f.data[14][4];
  if (!yellow_in && need <= meter_tc[m]) begin
    meter_tc[m] -= need;
    return 1;
  end
  if (need <= meter_te[m]) begin
    meter_te[m] -= need;
    frame_yellow = !me[98];
    return !me[98];
  end
  if (me[99]) meter_red[m] = 1;
  return 0;
endfunction

function void meter_written(int m, logic [255:0] e);
  meter_tbl[m] = {156'b0, 1'b0, e[99:0]};
  meter_tc[m] = longint'(e[47:24]) * TOKEN_ONE;
  meter_te[m] = longint'(e[95:72]) * TOKEN_ONE;
  meter_last[m] = cycle / METER_TICK_CYCLES;
  meter_red[m] = 0;
endfunction

// A yellow frame leaves with DEI 1 wherever it leaves tagged
function octets_t mark_yellow(octets_t d);
  octets_t body;
  if (!is_tagged(d)) return d;
  body = strip_fcs(d);
  body[14][4] = 1'b1;
  yellow_marked++;
  return with_fcs(body);
endfunction

function void psfp_status_cleared(int g, logic [31:0] bits);
endfunction

function logic [31:0] psfp_gate_octets(int g);
  return gate_octets[g];
endfunction
