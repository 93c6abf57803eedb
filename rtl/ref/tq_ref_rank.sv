// Refresh debt, tREFI timer, self-refresh state and pull-in request of one rank.
module tq_ref_rank
  import tq_pkg::*;
  import tq_csr_pkg::CFG_RESET;
#(
    parameter int unsigned DEBT_W = 5
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic        [    TREFI_W-1:0]           interval,        // TREFI, halved when hot
    input  logic        [REF_LIMIT_W-1:0]           postpone_limit,
    input  logic        [REF_LIMIT_W-1:0]           pullin_limit,
    input  logic        [  TIMEOUT_W-1:0]           pullin_timeout,
    input  logic        [   NUM_PASS-1:0]           ref_ab,          // per lane, to this rank
    input  logic        [   NUM_PASS-1:0]           ref_sb,
    input  logic        [   NUM_PASS-1:0]           sr_entry,
    input  logic        [   NUM_PASS-1:0]           sr_exit,
    input  logic        [   NUM_PASS-1:0][BA_W-1:0] ba,
    input  logic                                    stalled,
    output logic signed [     DEBT_W-1:0]           debt,
    output logic                                    urgent,          // also the column exemption
    output logic                                    pullin
);

  localparam int unsigned SUM_W = DEBT_W + 1;
  localparam int unsigned PAY_W = $clog2(NUM_PASS + 1);
  localparam logic signed [DEBT_W-1:0] DEBT_MAX = (1 << (DEBT_W - 1)) - 1;
  localparam logic signed [DEBT_W-1:0] DEBT_RESET = DEBT_W'(CFG_RESET.postpone_limit);
  localparam logic URGENT_RESET = CFG_RESET.postpone_limit <= REF_LIMIT_W'(DEBT_RESET);
  localparam logic [BANKS_PER_BG-1:0] SET_FULL = '1;

  // STATE
  logic [     TREFI_W-1:0] timer;
  logic                    in_sr;
  logic [BANKS_PER_BG-1:0] set_seen;
  logic [   TIMEOUT_W-1:0] age;
  logic                    lockout;

  // TICK
  logic                    tick;

  assign tick = !in_sr && ({1'b0, timer} + 1'b1 >= {1'b0, interval});

  // LANES IN ORDER
  logic [       PAY_W-1:0] pay;
  logic [BANKS_PER_BG-1:0] set_next;
  logic                    in_sr_next;
  logic                    entered;

  always_comb begin
    pay        = '0;
    set_next   = set_seen;
    in_sr_next = in_sr;
    entered    = 1'b0;
    for (int l = 0; l < NUM_PASS; l++) begin
      if (ref_ab[l]) begin
        pay      = pay + 1'b1;
        set_next = '0;
      end else if (ref_sb[l]) begin
        set_next[ba[l]] = 1'b1;
        if (set_next == SET_FULL) begin
          pay      = pay + 1'b1;
          set_next = '0;
        end
      end
      if (sr_entry[l]) begin
        in_sr_next = 1'b1;
        entered    = 1'b1;
      end
      if (sr_exit[l]) in_sr_next = 1'b0;
    end
  end

  // DEBT FOR EACH NUMBER OF PAYMENTS
  // Computed from state alone, so the lanes only pick one of them.
  logic signed [ SUM_W-1:0] debt_wide;
  logic signed [ SUM_W-1:0] floor_value;
  logic signed [DEBT_W-1:0] kept;
  logic signed [ SUM_W-1:0] limit_value;
  logic signed [ SUM_W-1:0] raw           [NUM_PASS+1];
  logic signed [DEBT_W-1:0] debt_option   [NUM_PASS+1];
  logic        [NUM_PASS:0] urgent_option;

  assign debt_wide   = $signed({debt[DEBT_W-1], debt});
  assign floor_value = -$signed(SUM_W'(pullin_limit));
  assign limit_value = $signed(SUM_W'(postpone_limit));
  assign kept        = (debt_wide < floor_value) ? debt : floor_value[DEBT_W-1:0];

  always_comb begin
    for (int p = 0; p <= NUM_PASS; p++) begin
      raw[p] = debt_wide + $signed(SUM_W'(tick)) - $signed(SUM_W'(p));
      if (raw[p] > $signed({1'b0, DEBT_MAX})) debt_option[p] = DEBT_MAX;
      else if (raw[p] < floor_value && p > int'(tick)) debt_option[p] = kept;
      else debt_option[p] = raw[p][DEBT_W-1:0];
      urgent_option[p] = $signed({debt_option[p][DEBT_W-1], debt_option[p]}) >= limit_value;
    end
  end

  // PULL-IN WITHOUT A PAYMENT
  logic                 timed_out;
  logic                 raise;
  logic                 pullin_kept;
  logic [TIMEOUT_W-1:0] age_kept;
  logic                 lockout_kept;

  assign timed_out = pullin && age >= pullin_timeout;
  assign raise     = !pullin && stalled && debt > 0 && !lockout;

  always_comb begin
    pullin_kept  = 1'b0;
    age_kept     = '0;
    lockout_kept = lockout && !tick;
    if (timed_out) begin
      lockout_kept = 1'b1;
    end else if (pullin) begin
      pullin_kept = 1'b1;
      age_kept    = age + 1'b1;
    end else if (raise) begin
      pullin_kept = 1'b1;
      age_kept    = TIMEOUT_W'(1);
    end
  end

  // REGISTERS
  logic paid;

  assign paid = pay != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timer    <= '0;
      in_sr    <= 1'b0;
      set_seen <= '0;
      debt     <= DEBT_RESET;
      pullin   <= 1'b0;
      age      <= '0;
      lockout  <= 1'b0;
      urgent   <= URGENT_RESET;
    end else begin
      timer    <= (in_sr || entered || tick) ? '0 : timer + 1'b1;
      in_sr    <= in_sr_next;
      set_seen <= set_next;
      debt     <= debt_option[pay];
      urgent   <= urgent_option[pay];
      if (paid) begin
        pullin  <= 1'b0;
        age     <= '0;
        lockout <= 1'b0;
      end else begin
        pullin  <= pullin_kept;
        age     <= age_kept;
        lockout <= lockout_kept;
      end
    end
  end

endmodule
