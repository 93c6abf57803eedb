// Register-bus handshake and event-log checks for tq_stats.
module tq_stats_chk
  import tq_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   req,
    input logic                   ack,
    input logic                   busy,
    input logic [    NUM_INT-1:0] irq_cause,
    input logic [            6:0] log_count,
    input logic                   log_overflow,
    input logic                   log_drop,
    input logic                   pool_expiry,
    input logic                   pool_issue,
    input logic [NUM_TENANTS-1:0] reached,
    input logic [NUM_TENANTS-1:0] tenant_int_enable,
    input logic [NUM_TENANTS-1:0] at_limit,
    input logic                   rh_in_force,
    input logic [NUM_RANKS_TOTAL-1:0] mmt_reach,
    input logic                   mmt_reached
);

  localparam int unsigned LOG_DEPTH = 64;

  // REGISTER BUS
  a_req_idle :
  assert property (@(posedge clk) disable iff (!rst_n) req |-> !busy)
  else $error("statistics request while one is open");

  a_ack_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) req |=> !ack ##1 ack)
  else $error("statistics request not acknowledged in the second cycle after it");

  a_ack_single :
  assert property (@(posedge clk) disable iff (!rst_n) ack |=> !ack)
  else $error("acknowledge longer than one cycle");

  a_ack_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ack |-> busy)
  else $error("acknowledge without a request");

  // INTERRUPT CAUSES
  a_local_causes :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !irq_cause[INT_CLAMP] && !irq_cause[INT_COMMIT_DONE])
  else $error("statistics raised a cause that belongs to the register block");

  // Each pool cause follows its event by one cycle here, two at INT_STATUS
  a_pool_lease_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
                   irq_cause[INT_POOL_LEASE] == $past(pool_expiry && rst_n))
  else $error("POOL_LEASE cause does not follow the pool's lease expiry");

  a_pool_regen_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
                   irq_cause[INT_POOL_REGEN] == $past(pool_issue && rst_n))
  else $error("POOL_REGEN cause does not follow the pool's token issue");

  // TENANT FLAGS AND CAUSE
  // The cause follows an enabled pulse by one cycle here, two at INT_STATUS, where the flag is set
  a_tenant_limit_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
                   irq_cause[INT_TENANT_LIMIT] == $past(|(reached & tenant_int_enable) && rst_n))
  else $error("TENANT_LIMIT cause does not follow an enabled tenant's limit pulse");

  for (genvar u = 0; u < NUM_TENANTS; u++) begin : g_tenant
    a_at_limit_set :
    assert property (@(posedge clk) disable iff (!rst_n) reached[u] |-> ##2 at_limit[u])
    else $error("tenant %0d limit pulse did not set its TENANT_AT_LIMIT flag", u);

    a_at_limit_source :
    assert property (@(posedge clk) disable iff (!rst_n)
                     $rose(at_limit[u]) |-> $past(reached[u], 2))
    else $error("tenant %0d flag set without a limit pulse two cycles before", u);
  end

  // STEERING FLAG AND CAUSE
  // Both follow a RAAMMT rise under steering as the tenant flag and cause follow a limit pulse
  a_rh_mmt_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
                   irq_cause[INT_RH_MMT] == $past(rh_in_force && (mmt_reach != '0) && rst_n))
  else $error("RH_MMT cause does not follow a RAAMMT rise under steering");

  a_mmt_reached_set :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (rh_in_force && mmt_reach != '0) |-> ##2 mmt_reached)
  else $error("a RAAMMT rise under steering did not set RH_STATUS.MMT_REACHED");

  a_mmt_reached_source :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $rose(mmt_reached) |-> $past(rh_in_force && (mmt_reach != '0), 2))
  else $error("RH_STATUS.MMT_REACHED set without a RAAMMT rise under steering two cycles before");

  // EVENT LOG
  a_log_count :
  assert property (@(posedge clk) disable iff (!rst_n) log_count <= 7'(LOG_DEPTH))
  else $error("event log holds more than its depth");

  a_log_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) log_drop |=> log_overflow)
  else $error("a lost event did not set OVERFLOW");

  a_overflow_cause :
  assert property (@(posedge clk) disable iff (!rst_n) log_drop |=> irq_cause[INT_LOG_OVERFLOW])
  else $error("a lost event did not raise LOG_OVERFLOW");

endmodule
