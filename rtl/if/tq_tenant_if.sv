// Tenant activate permits from tq_tenant to the gate, the shared split priority, and readouts.
interface tq_tenant_if;
  import tq_pkg::*;

  logic [NUM_SUBCH-1:0][NUM_TENANTS-1:0][ALLOW_W-1:0] allow;  // registered permits, 0..2
  logic [NUM_TENANTS-1:0][TENANT_SUM_W-1:0] sum;  // window sums
  logic [NUM_TENANTS-1:0] reached;  // one-cycle pulse, the window sum reached the tenant's limit

  // Subchannel that gets the last units of every channel-wide headroom in the next cycle, from
  // the split state in tq_act_budget
  logic split_priority;
  logic [NUM_SUBCH-1:0] reserve;  // the subchannel's split flag at the end of the last cycle
  logic [NUM_SUBCH-1:0][TENANT_W-1:0] reserve_tenant;  // tenant of the withhold that set the flag

  modport tenant(
      output allow,
      output sum,
      output reached,
      input split_priority,
      input reserve,
      input reserve_tenant
  );
  modport source(output allow, output sum, output reached);
  modport budget(output split_priority, output reserve, output reserve_tenant);
  modport gate(input allow);
  modport stats(input sum, input reached);
endinterface
