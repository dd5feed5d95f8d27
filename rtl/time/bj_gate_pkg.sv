// Types shared inside the time and gate engine

package bj_gate_pkg;
  import bj_pkg::*;

  // Schedule times are nanoseconds since the epoch, modulo 2^64, and are
  // compared through their signed difference
  localparam int LIN_W = 64;
  localparam int INC_W = 9;
  localparam int REG_OFFSET_W = 5;
  localparam int NUM_LISTS = NUM_NET_PORTS + NUM_SGATES;
  localparam int LIST_W = $clog2(NUM_LISTS);
  localparam int LIST_IDX_W = GCL_IDX_W > SGCL_IDX_W ? GCL_IDX_W : SGCL_IDX_W;
  localparam logic [LIN_W-1:0] STEP_MARGIN_NS = 64'd65536;

  typedef logic [LIN_W-1:0] bj_lin_t;

  // Walkers and calculators keep times modulo 2^SLOT_W. Every event they
  // compare lies within one interval, one cycle time or one extension of the
  // schedule time, and a change time further out is kept from them until it
  // comes within NEAR_W bits.
  localparam int SLOT_W = 35;
  localparam int NEAR_W = 33;

  typedef logic [SLOT_W-1:0] bj_slot_t;

  // Whole 2^NEAR_W ns steps between the schedule time and a change time
  localparam int LAPS_W = LIN_W - 1 - NEAR_W;

  typedef logic [LAPS_W-1:0] bj_laps_t;

  // Walkers per next-change calculator. A job waits at most one turn of the
  // others, and with 16 the next entry is read within the 32-cycle minimum
  // interval even when every list changes in the same clock.
  localparam int GATE_CALC_CLIENTS = 16;

  // Port list rows: interval, then operation and gate states, then the
  // offsets to the next close of each class and a mask of classes that
  // never close
  localparam int PORT_ENTRY_W = INTERVAL_W + 2 + NUM_CLASSES;
  localparam int PORT_ROW_W = PORT_ENTRY_W + NUM_CLASSES * INTERVAL_W + NUM_CLASSES;
  localparam int SGATE_ENTRY_W = INTERVAL_W + 2 + CLASS_W;

  typedef struct packed {
    bj_gate_op_e            op;
    logic [NUM_CLASSES-1:0] states;
    logic [INTERVAL_W-1:0]  interval;
  } bj_port_entry_t;

  // Row of the advance walker, which needs no gate states
  typedef struct packed {
    bj_gate_op_e           op;
    logic [INTERVAL_W-1:0] interval;
  } bj_advance_row_t;

  // Close offsets of a port entry, kept in the list RAM above the entry
  typedef struct packed {
    logic [NUM_CLASSES-1:0]                 never;
    logic [NUM_CLASSES-1:0][INTERVAL_W-1:0] close;
  } bj_close_row_t;

  typedef struct packed {
    logic [NUM_CLASSES-1:0]                 never;
    logic [NUM_CLASSES-1:0][INTERVAL_W-1:0] close;
    bj_gate_op_e                            op;
    logic [NUM_CLASSES-1:0]                 states;
    logic [INTERVAL_W-1:0]                  interval;
  } bj_port_row_t;

  typedef struct packed {
    bj_class_t             ipv;
    logic                  ipv_valid;
    logic                  open;
    logic [INTERVAL_W-1:0] interval;
  } bj_sgate_row_t;

  // Parameters of a list as written, and as latched for its pending and
  // operational copies
  typedef struct packed {
    logic [31:0]      cycle;
    logic [31:0]      ext;
    logic [NS_W-1:0]  base_ns;
    logic [SEC_W-1:0] base_sec;
    logic [30:0]      advance;
  } bj_gate_admin_t;

  localparam int GATE_STATUS_W = 6;

  // Register access of one list, word offset within its window
  typedef struct packed {
    logic                    wr;
    logic                    rd;
    logic [REG_OFFSET_W-1:0] offset;
    logic [31:0]             wdata;
    logic [3:0]              strb;
  } bj_list_reg_req_t;

  // Table access of one list, already checked for range and operation
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic                  oper;
    logic [LIST_IDX_W-1:0] entry;
    logic [63:0]           wdata;
  } bj_list_tbl_req_t;

  // Work for the shared schedule calculator. conv forms base_lin from the
  // base time, roll finds the first cycle start at or after ref + offset,
  // and secns turns that start back into seconds and nanoseconds.
  typedef struct packed {
    logic             conv;
    logic             roll;
    logic             secns;
    logic             ref_now;
    logic [SEC_W-1:0] base_sec;
    logic [NS_W-1:0]  base_ns;
    bj_lin_t          base_lin;
    logic [31:0]      cycle;
    bj_lin_t          offset;
    bj_lin_t          ref_lin;
  } bj_math_req_t;

  typedef struct packed {
    bj_lin_t          base_lin;
    bj_lin_t          start_sched;
    bj_lin_t          start_lin;
    logic [SEC_W-1:0] start_sec;
    logic [NS_W-1:0]  start_ns;
  } bj_math_rsp_t;

  // Schedule of one list as the step scan reads it from the bank RAM
  typedef struct packed {
    logic [SEC_W-1:0] base_sec;
    logic [NS_W-1:0]  base_ns;
    bj_lin_t          base_lin;
    logic [31:0]      cycle;
    logic [31:0]      advance;
  } bj_list_sched_t;

  // Work for the next-change calculators: the walker's running entry and
  // cycle, and the change it may have to meet
  typedef struct packed {
    logic                  new_cycle;
    logic                  pend;
    bj_slot_t              start;
    bj_slot_t              own_end;
    bj_slot_t              cct;
    logic [INTERVAL_W-1:0] interval;
    logic [31:0]           cycle;
    logic [31:0]           ext;
    logic                  last;
  } bj_calc_job_t;

  typedef struct packed {
    bj_slot_t         own_end;
    bj_slot_t         cycle_end;
    logic             cut;
    logic             follow;
    logic [INC_W-1:0] gap;
    logic             next;
    bj_slot_t         next_time;
  } bj_calc_rsp_t;

  // Gate states of a list before its first entry
  function automatic logic [NUM_CLASSES-1:0] admin_states_reset(input bit port);
    return port ? '1 : NUM_CLASSES'(1);
  endfunction

  // True when time a is at or after time b
  function automatic logic lin_ge(input bj_lin_t a, input bj_lin_t b);
    bj_lin_t diff;
    diff = a - b;
    return !diff[LIN_W-1];
  endfunction

  // The same modulo the slot width
  function automatic logic slot_ge(input bj_slot_t a, input bj_slot_t b);
    bj_slot_t diff;
    diff = a - b;
    return !diff[SLOT_W-1];
  endfunction

endpackage
