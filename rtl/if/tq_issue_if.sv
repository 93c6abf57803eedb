// Issue bus: the gate's decision in stage C2, seen by every state unit in the same cycle.
interface tq_issue_if;
  import tq_pkg::*;

  issue_t [NUM_SUBCH-1:0][NUM_PASS-1:0] lane;  // passed commands, lane 0 first in offer order
  outcome_e [NUM_SUBCH-1:0][NUM_CAND-1:0] outcome;  // fate of every candidate
  logic     [NUM_SUBCH-1:0][NUM_RANKS-1:0] stalled;   // rank had an activate, read or write left out by a throttle
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] offered;  // rank had any candidate offered
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_KINDS-1:0] withheld;  // throttle leave-outs by kind
  logic     [NUM_SUBCH-1:0][NUM_RANKS-1:0][NUM_KINDS-1:0] charged;   // throttled kinds passed and charged
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0] credit_out;  // throttle leave-out with the energy credit closed
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0] other_out;  // throttle leave-out that another throttle refused
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0] tenant_out;  // throttle leave-out of an activate, tenant permit short
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0] split_out;  // the same, and only a channel-wide headroom refused it
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0] split_clear;  // activate left out by a rule that no headroom frees
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] hot_pass;  // an activate to a hot bank of the rank passed
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] steered;  // an activate of the rank left out, steering refused it

  modport gate(
      output lane,
      output outcome,
      output stalled,
      output offered,
      output withheld,
      output charged,
      output credit_out,
      output other_out,
      output tenant_out,
      output split_out,
      output split_clear,
      output hot_pass,
      output steered
  );
  modport unit(
      input lane,
      input outcome,
      input stalled,
      input offered,
      input withheld,
      input charged,
      input credit_out,
      input other_out,
      input tenant_out,
      input split_out,
      input split_clear,
      input hot_pass,
      input steered
  );
endinterface
