// SIZES
localparam int NUM_UNITS = 12;
localparam int FREE_MAX = 8191;
localparam int LIMIT_MAX = 65535;

// Plan variants of the reference model, for the design-review cases
typedef enum int {
  PLAN_SPEC,           // the specification
  PLAN_DISABLE_RETURN, // a disable returns to the base at once
  PLAN_LEASE,          // lenders restore at the lease and the master waits one round
  PLAN_NO_RECALL       // lent budget comes back only from free budget
} plan_e;

// Configuration of one unit as the testbench drives it
typedef struct {
  int pwr_limit;
  bit enable;
  bit master;
  int step;
  int margin;
  int floor;
  int max_borrow;
  int lease;
  int round;
} pool_cfg_t;

// Inputs of one unit in one cycle
typedef struct {
  bit        rst_n;
  bit        valid;
  bit [31:0] data;
  pool_cfg_t cfg;
  int        meas;
  bit        meas_valid;
  bit        bound;
} unit_in_t;

// Outputs of one unit in one cycle
typedef struct {
  bit          valid;
  bit [31:0]   data;
  int          limit;
  bit          in_use;
  bit          rejoin;       // state.rejoin
  bit          loop_rejoin;  // pool_if.rejoin
  int          borrowed;
  int          lent;
  int          claim;
  int          e;
  int          epoch;
  bit          drain;
  pool_event_t ev;
} unit_out_t;

// Visit cases, in the order of the table
typedef enum int {
  V_NONE,
  V_DRAIN_BORROWED,
  V_DRAIN_LENT,
  V_PAY,
  V_RETURN_LEND,
  V_BORROW,
  V_KEEP,
  V_RECALL,
  V_COUNT
} visit_e;

function automatic string visit_name(visit_e v);
  case (v)
    V_DRAIN_BORROWED: return "drain-borrowed";
    V_DRAIN_LENT:     return "drain-lent";
    V_PAY:            return "pay-recall";
    V_RETURN_LEND:    return "return-and-lend";
    V_BORROW:         return "borrow";
    V_KEEP:           return "keep";
    V_RECALL:         return "recall";
    default:          return "none";
  endcase
endfunction

// FLIT FIELDS
function automatic bit is_token(bit [31:0] d);
  return d[31:30] == FLIT_TOKEN;
endfunction

function automatic int flit_epoch(bit [31:0] d);
  return int'(d[29:26]);
endfunction

function automatic int flit_free(bit [31:0] d);
  return int'(d[25:13]);
endfunction

function automatic int flit_recall(bit [31:0] d);
  return int'(d[12:0]);
endfunction

function automatic bit [31:0] make_token(int epoch, int free, int recall);
  return {FLIT_TOKEN, 4'(epoch), 13'(free), 13'(recall)};
endfunction

function automatic string flit_str(bit valid, bit [31:0] d);
  if (!valid) return "-";
  if (!is_token(d)) return $sformatf("other[%h]", d);
  return $sformatf("token[e%0d F%0d R%0d]", flit_epoch(d), flit_free(d), flit_recall(d));
endfunction

// ARITHMETIC
function automatic int min2(int a, int b);
  return (a < b) ? a : b;
endfunction

function automatic int min3(int a, int b, int c);
  return min2(min2(a, b), c);
endfunction

function automatic int min4(int a, int b, int c, int d);
  return min2(min3(a, b, c), d);
endfunction

function automatic int max2(int a, int b);
  return (a > b) ? a : b;
endfunction

function automatic int clip_limit(int e);
  if (e < 0) return 0;
  if (e > LIMIT_MAX) return LIMIT_MAX;
  return e;
endfunction

function automatic pool_cfg_t default_cfg();
  pool_cfg_t c;
  c.pwr_limit  = 10000;
  c.enable     = 1'b1;
  c.master     = 1'b0;
  c.step       = 250;
  c.margin     = 500;
  c.floor      = 0;
  c.max_borrow = 4000;
  c.lease      = 1024;
  c.round      = 128;
  return c;
endfunction
