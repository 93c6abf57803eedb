// Activates of the tenant under proof on the issue bus, all of them and the plain passes.
module tq_formal_tenant_count
  import tq_pkg::*;
#(
    localparam int unsigned MAX_ADD = NUM_SUBCH * NUM_PASS,
    localparam int unsigned ADD_W   = $clog2(MAX_ADD + 1)
) (
    input logic   [TENANT_W-1:0]                tenant,
    input issue_t [NUM_SUBCH-1:0][NUM_PASS-1:0] lane,
    input logic   [NUM_SUBCH-1:0][NUM_PASS-1:0] share,    // under the minimum share of its rank
    output logic  [   ADD_W-1:0]                charged,
    output logic  [   ADD_W-1:0]                plain     // neither forced nor under the share
);

  always_comb begin
    charged = '0;
    plain   = '0;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int l = 0; l < NUM_PASS; l++) begin
        if (lane[s][l].valid && lane[s][l].cls == CLS_ACT && lane[s][l].tenant == tenant) begin
          charged = charged + 1'b1;
          if (!lane[s][l].forced && !share[s][l]) plain = plain + 1'b1;
        end
      end
    end
  end

endmodule
