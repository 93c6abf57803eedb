// BOARD EMERGENCY PIN, DRIVEN BETWEEN CLOCK EDGES
class tq_emer_driver;
  virtual tq_pwr_if vif;
  tq_cmd_env env;
  int half_period = 5;         // time units, as the testbench clock

  bit level;
  longint edge_cycle;          // cycle whose closing edge first samples the new level
  int edge_phase;              // time units after the edge that opens that cycle

  function new(virtual tq_pwr_if vif, tq_cmd_env env);
    this.vif = vif;
    this.env = env;
    vif.emergency = 1'b0;
  endfunction

  // Change the pin at a random phase of the coming cycle. Phases on a clock edge are skipped so
  // the cycle that samples the change is known exactly.
  task drive(bit value);
    int phase;
    @(posedge vif.clk);
    do phase = $urandom_range(2 * half_period - 1, 1); while (phase == half_period);
    #(phase);
    vif.emergency = value;
    level = value;
    edge_phase = phase;
    edge_cycle = phase < half_period ? env.cycle : env.cycle - 1;
  endtask

  // High for a whole number of edges; a pulse seen by fewer than F edges must not qualify
  task pulse(int edges);
    drive(1'b1);
    repeat (edges) @(posedge vif.clk);
    #(1);
    vif.emergency = 1'b0;
    level = 1'b0;
  endtask
endclass
