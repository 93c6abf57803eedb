// Board emergency input: synchronizer and glitch filter giving the qualified level.
module tq_therm_emer (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       emergency_in,
    input  logic [1:0] filter,        // filter length minus one
    output logic       level,
    output logic       rise
);

  localparam int unsigned HIST_W = 3;  // longest filter less the current cycle

  // SYNCHRONIZER
  logic synced;

  tq_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (emergency_in),
      .q    (synced)
  );

  // FILTER
  logic [HIST_W-1:0] history_q;  // bit 0 is the previous cycle
  logic              level_q;
  logic              rise_q;
  logic              all_high;
  logic              all_low;
  logic              level_next;

  always_comb begin
    all_high = synced;
    all_low  = !synced;
    for (int unsigned i = 0; i < HIST_W; i++) begin
      if (filter > 2'(i)) begin
        all_high = all_high && history_q[i];
        all_low  = all_low && !history_q[i];
      end
    end

    if (all_high) level_next = 1'b1;
    else if (all_low) level_next = 1'b0;
    else level_next = level_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history_q <= '0;
      level_q   <= 1'b0;
      rise_q    <= 1'b0;
    end else begin
      history_q <= {history_q[HIST_W-2:0], synced};
      level_q   <= level_next;
      rise_q    <= level_next && !level_q;
    end
  end

  assign level = level_q;
  assign rise  = rise_q;

endmodule
