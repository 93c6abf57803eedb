// APB register file with the commit path, status, clamp flags and interrupts.
module tq_csr
  import tq_pkg::*;
  import tq_csr_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              psel,
    input  logic                              penable,
    input  logic                              pwrite,
    input  logic             [APB_ADDR_W-1:0] paddr,
    input  logic             [APB_DATA_W-1:0] pwdata,
    input  logic             [           3:0] pstrb,
    input  logic             [           2:0] pprot,
    output logic             [APB_DATA_W-1:0] prdata,
    output logic                              pready,
    output logic                              pslverr,
    output logic                              irq,
           tq_cfg_if.csr                      cfg_if,
           tq_regbus_if.host                  stats_bus,
           tq_telem_if.unit                   telem_if,
           tq_therm_if.unit                   therm_if,
           tq_loop_if.unit                    loop_if
);

  localparam int unsigned INDEX_W = 6;
  localparam int unsigned PAGE_W = 4;
  localparam logic [PAGE_W-1:0] PAGE_CONTROL = 4'h0;
  localparam int unsigned FLAGS_TOP_W = NUM_CLAMP_FLAGS - 2 * WORD_W;  // CLAMP_FLAGS2

  // The shadow set runs past the end of its first page, so shadow and active words are found by
  // range. Both ranges start on a page boundary, so one subtract gives the word of either.
  localparam int unsigned SET_INDEX_W = $clog2(NUM_WORDS);
  localparam int unsigned SPAN_W = 8;
  localparam logic [APB_ADDR_W-1:0] ACTIVE_BASE = SHADOW_BASE + ACTIVE_OFFSET;
  localparam logic [APB_ADDR_W-1:0] ACTIVE_LAST = SHADOW_LAST + ACTIVE_OFFSET;
  localparam logic [SPAN_W-1:0] SET_BASE = SPAN_W'(SHADOW_BASE >> 2);

  // Indices of the control page
  localparam logic [INDEX_W-1:0] I_ID = INDEX_W'(REG_ID >> 2);
  localparam logic [INDEX_W-1:0] I_CTRL = INDEX_W'(REG_CTRL >> 2);
  localparam logic [INDEX_W-1:0] I_STATUS = INDEX_W'(REG_STATUS >> 2);
  localparam logic [INDEX_W-1:0] I_FLAGS0 = INDEX_W'(REG_CLAMP_FLAGS0 >> 2);
  localparam logic [INDEX_W-1:0] I_FLAGS1 = INDEX_W'(REG_CLAMP_FLAGS1 >> 2);
  localparam logic [INDEX_W-1:0] I_COUNT = INDEX_W'(REG_CLAMP_COUNT >> 2);
  localparam logic [INDEX_W-1:0] I_INT_STATUS = INDEX_W'(REG_INT_STATUS >> 2);
  localparam logic [INDEX_W-1:0] I_INT_ENABLE = INDEX_W'(REG_INT_ENABLE >> 2);
  localparam logic [INDEX_W-1:0] I_EST_RECIP = INDEX_W'(REG_EST_RECIP >> 2);
  localparam logic [INDEX_W-1:0] I_TENANT_INT_ENABLE = INDEX_W'(REG_TENANT_INT_ENABLE >> 2);
  localparam logic [INDEX_W-1:0] I_FLAGS2 = INDEX_W'(REG_CLAMP_FLAGS2 >> 2);

  // A TENANT_MAP field keeps log2 of the tenant count in bits, so the count must be a power of 2
  if ((NUM_TENANTS & (NUM_TENANTS - 1)) != 0 || NUM_TENANTS > MAX_TENANTS) begin : g_tenants_bad
    $error("TQ_TENANTS must be a power of 2 no larger than %0d", MAX_TENANTS);
  end

  // REGISTERS
  cfg_t                       shadow_q;
  cfg_t                       active_q;
  logic [      WINDOWS_W-1:0] windows_q;
  logic                       pending_q;
  logic                       start_q;
  logic [NUM_CLAMP_FLAGS-1:0] flags_q;
  logic [          CNT_W-1:0] clamp_count_q;
  logic [        NUM_INT-1:0] int_status_q;
  logic [        NUM_INT-1:0] int_enable_q;
  logic [    NUM_TENANTS-1:0] tenant_int_enable_q;
  logic                       irq_q;

  // ADDRESS DECODE
  logic [         PAGE_W-1:0] page;
  logic [        INDEX_W-1:0] index;
  logic [         SPAN_W-1:0] span;
  logic [    SET_INDEX_W-1:0] set_index;
  logic                       aligned;
  logic                       control_hit;
  logic                       shadow_hit;
  logic                       active_hit;
  logic                       stats_hit;
  logic                       read_only;
  logic                       forward;
  logic                       local_error;

  assign page = paddr[APB_ADDR_W-1:8];
  assign index = paddr[7:2];
  assign span = paddr[SPAN_W+1:2] - SET_BASE;
  assign set_index = span[SET_INDEX_W-1:0];
  assign aligned = (paddr[1:0] == 2'b00);
  assign control_hit = (page == PAGE_CONTROL) && (index <= I_FLAGS2);
  assign shadow_hit = (paddr >= SHADOW_BASE) && (paddr <= SHADOW_LAST);
  assign active_hit = (paddr >= ACTIVE_BASE) && (paddr <= ACTIVE_LAST);
  assign stats_hit = (paddr >= STATS_BASE) && (paddr <= STATS_LAST);
  assign read_only = active_hit ||
      (control_hit && ((index == I_ID) || (index == I_STATUS) || (index == I_EST_RECIP)));

  // Unprivileged writes are refused here, so the statistics unit never sees them
  assign forward = stats_hit && aligned && (!pwrite || pprot[0]);
  assign local_error = !aligned || !(control_hit || shadow_hit || active_hit || stats_hit)
                     || (pwrite && (!pprot[0] || read_only));

  // READ DATA
  words_t                  shadow_words;
  words_t                  active_words;
  logic   [APB_DATA_W-1:0] status_word;
  logic   [APB_DATA_W-1:0] read_data;

  assign shadow_words = cfg_to_words(shadow_q);
  assign active_words = cfg_to_words(active_q);

  always_comb begin
    status_word        = '0;
    status_word[0]     = pending_q;
    status_word[1]     = therm_if.emergency;
    status_word[3:2]   = telem_if.pwr_src;
    status_word[5:4]   = telem_if.temp_lost;
    status_word[10:8]  = therm_if.step[0];
    status_word[14:12] = therm_if.step[1];
    status_word[15]    = loop_if.safe;
    status_word[16]    = loop_if.in_force;
  end

  always_comb begin
    read_data = '0;
    if (control_hit) begin
      case (index)
        I_ID:                read_data = ID_VALUE;
        I_CTRL:              read_data = APB_DATA_W'(pending_q);
        I_STATUS:            read_data = status_word;
        I_FLAGS0:            read_data = flags_q[WORD_W-1:0];
        I_FLAGS1:            read_data = flags_q[2*WORD_W-1:WORD_W];
        I_FLAGS2:            read_data = APB_DATA_W'(flags_q[NUM_CLAMP_FLAGS-1:2*WORD_W]);
        I_COUNT:             read_data = clamp_count_q;
        I_INT_STATUS:        read_data = APB_DATA_W'(int_status_q);
        I_INT_ENABLE:        read_data = APB_DATA_W'(int_enable_q);
        I_EST_RECIP:         read_data = active_q.est_recip;
        I_TENANT_INT_ENABLE: read_data = APB_DATA_W'(tenant_int_enable_q);
        default:             read_data = '0;
      endcase
    end else if (shadow_hit) begin
      read_data = shadow_words[set_index];
    end else if (active_hit) begin
      read_data = active_words[set_index];
    end
  end

  // APB RESPONSE
  // PREADY, PSLVERR and PRDATA are registered, so a local access is decoded in the setup phase and
  // answered in the first access cycle. A statistics access asks the bus in its first access cycle
  // and is answered in the cycle after the acknowledge.
  logic                  pready_q;
  logic                  pslverr_q;
  logic [APB_DATA_W-1:0] prdata_q;
  logic                  local_q;  // the response being given is a local one
  logic                  stats_busy_q;
  logic                  stats_req_q;
  logic                  stats_write_q;
  logic [APB_ADDR_W-1:0] stats_addr_q;
  logic [APB_DATA_W-1:0] stats_wdata_q;
  logic [APB_STRB_W-1:0] stats_strb_q;
  logic                  needs_answer;
  logic                  local_answer;
  logic                  stats_ask;
  logic                  stats_answer;

  assign needs_answer = psel && !(penable && pready_q);
  assign local_answer = needs_answer && !forward && !stats_busy_q;
  assign stats_ask    = needs_answer && forward && !stats_busy_q;
  assign stats_answer = stats_busy_q && stats_bus.ack;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pready_q      <= 1'b0;
      pslverr_q     <= 1'b0;
      prdata_q      <= '0;
      local_q       <= 1'b0;
      stats_busy_q  <= 1'b0;
      stats_req_q   <= 1'b0;
      stats_write_q <= 1'b0;
      stats_addr_q  <= '0;
      stats_wdata_q <= '0;
      stats_strb_q  <= '0;
    end else begin
      pready_q    <= local_answer || stats_answer;
      local_q     <= local_answer;
      stats_req_q <= stats_ask;
      if (local_answer) begin
        pslverr_q <= local_error;
        prdata_q  <= (local_error || pwrite) ? '0 : read_data;
      end else if (stats_answer) begin
        pslverr_q <= stats_bus.error;
        prdata_q  <= stats_bus.rdata;
      end else begin
        pslverr_q <= 1'b0;
        prdata_q  <= '0;
      end
      if (stats_ask) begin
        stats_busy_q  <= 1'b1;
        stats_write_q <= pwrite;
        stats_addr_q  <= paddr;
        stats_wdata_q <= pwdata;
        stats_strb_q  <= pstrb;
      end else if (stats_answer) begin
        stats_busy_q <= 1'b0;
      end
    end
  end

  // Reset is synchronous, so PREADY and irq are gated with rst_n to read 0 from the first reset cycle
  assign pready = pready_q && rst_n;
  assign pslverr = pslverr_q && pready;
  assign prdata = prdata_q;

  assign stats_bus.req = stats_req_q;
  assign stats_bus.write = stats_write_q;
  assign stats_bus.addr = stats_addr_q;
  assign stats_bus.wdata = stats_wdata_q;
  assign stats_bus.strb = stats_strb_q;

  // LOCAL WRITE
  logic                  write_fire;
  logic [APB_DATA_W-1:0] byte_mask;

  assign write_fire = psel && penable && pready_q && local_q && pwrite && !pslverr_q;
  assign byte_mask  = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

  logic write_ctrl;
  logic write_flags0;
  logic write_flags1;
  logic write_flags2;
  logic write_count;
  logic write_int_status;
  logic write_int_enable;
  logic write_tenant_int_enable;
  logic write_shadow;

  assign write_ctrl              = write_fire && control_hit && (index == I_CTRL);
  assign write_flags0            = write_fire && control_hit && (index == I_FLAGS0);
  assign write_flags1            = write_fire && control_hit && (index == I_FLAGS1);
  assign write_flags2            = write_fire && control_hit && (index == I_FLAGS2);
  assign write_count             = write_fire && control_hit && (index == I_COUNT);
  assign write_int_status        = write_fire && control_hit && (index == I_INT_STATUS);
  assign write_int_enable        = write_fire && control_hit && (index == I_INT_ENABLE);
  assign write_tenant_int_enable = write_fire && control_hit && (index == I_TENANT_INT_ENABLE);
  assign write_shadow            = write_fire && shadow_hit;

  // SHADOW SET
  words_t shadow_merged;

  always_comb begin
    shadow_merged = shadow_words;
    if (write_shadow) begin
      shadow_merged[set_index] = (shadow_words[set_index] & ~byte_mask) | (pwdata & byte_mask);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_q <= words_to_cfg(RESET_WORDS, '0);
    end else begin
      shadow_q <= words_to_cfg(shadow_merged, '0);
    end
  end

  // COMMIT
  logic                       commit_request;
  logic                       commit;
  logic                       sanitized;
  cfg_t                       sanitized_cfg;
  logic [      WINDOWS_W-1:0] sanitized_windows;
  logic [NUM_CLAMP_FLAGS-1:0] clamp_flags;
  logic [    CLAMP_SUM_W-1:0] clamp_sum;
  logic                       bucket_end;

  assign commit_request = write_ctrl && pstrb[0] && pwdata[0] && !pending_q;
  assign commit         = bucket_end && sanitized;

  tq_csr_sanitize u_sanitize (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (start_q),
      .shadow (shadow_q),
      .accept (commit),
      .done   (sanitized),
      .result (sanitized_cfg),
      .windows(sanitized_windows),
      .flags  (clamp_flags),
      .count  (clamp_sum)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      start_q   <= 1'b0;
      active_q  <= CFG_RESET;
      windows_q <= RESET_WINDOWS;
    end else begin
      start_q <= commit_request;
      if (commit_request) begin
        pending_q <= 1'b1;
      end else if (commit) begin
        pending_q <= 1'b0;
      end
      if (commit) begin
        active_q  <= sanitized_cfg;
        windows_q <= sanitized_windows;
      end
    end
  end

  // TIMEBASE
  tq_timebase u_timebase (
      .clk       (clk),
      .rst_n     (rst_n),
      .bucket_len(active_q.bucket_len),
      .windows   (windows_q),
      .bucket_end(bucket_end),
      .window_end(cfg_if.window_end),
      .period_end(cfg_if.period_end),
      .bucket    (cfg_if.bucket)
  );

  // TENANT_INT_ENABLE joins the active set at the output, so active_q changes only at a commit
  always_comb begin
    cfg_if.cfg                   = active_q;
    cfg_if.cfg.tenant_int_enable = tenant_int_enable_q;
  end

  assign cfg_if.commit     = commit;
  assign cfg_if.bucket_end = bucket_end;

  // CLAMP FLAGS AND COUNT
  // A write and a commit in the same cycle: the write acts first, so nothing the commit adds is lost.
  logic [NUM_CLAMP_FLAGS-1:0] flags_clear;
  logic [          CNT_W-1:0] count_kept;

  always_comb begin
    flags_clear = '0;
    if (write_flags0) begin
      flags_clear[WORD_W-1:0] = pwdata & byte_mask;
    end
    if (write_flags1) begin
      flags_clear[2*WORD_W-1:WORD_W] = pwdata & byte_mask;
    end
    if (write_flags2) begin
      flags_clear[NUM_CLAMP_FLAGS-1:2*WORD_W] = FLAGS_TOP_W'(pwdata & byte_mask);
    end
    count_kept = write_count ? (clamp_count_q & ~byte_mask) : clamp_count_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flags_q       <= '0;
      clamp_count_q <= '0;
    end else begin
      flags_q       <= (flags_q & ~flags_clear) | (commit ? clamp_flags : '0);
      clamp_count_q <= count_kept + (commit ? CNT_W'(clamp_sum) : '0);
    end
  end

  // INTERRUPTS
  logic [NUM_INT-1:0] int_cause;
  logic [NUM_INT-1:0] int_clear;
  logic [NUM_INT-1:0] int_status_d;
  logic [NUM_INT-1:0] int_enable_d;

  // CLAMP and COMMIT_DONE come from here, every other cause from the statistics unit
  always_comb begin
    int_cause                  = stats_bus.irq_cause;
    int_cause[INT_CLAMP]       = commit && (clamp_flags != '0);
    int_cause[INT_COMMIT_DONE] = commit;
    int_clear                  = write_int_status ? NUM_INT'(pwdata & byte_mask) : '0;
    int_status_d               = (int_status_q & ~int_clear) | int_cause;
    int_enable_d               = int_enable_q;
    if (write_int_enable) begin
      int_enable_d = NUM_INT'((APB_DATA_W'(int_enable_q) & ~byte_mask) | (pwdata & byte_mask));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_status_q <= '0;
      int_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      int_status_q <= int_status_d;
      int_enable_q <= int_enable_d;
      irq_q        <= |(int_status_d & int_enable_d);
    end
  end

  // TENANT INTERRUPT ENABLES
  // Bits of absent tenants are not kept, so they read 0 and ignore writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tenant_int_enable_q <= '0;
    end else if (write_tenant_int_enable) begin
      tenant_int_enable_q <= NUM_TENANTS'((APB_DATA_W'(tenant_int_enable_q) & ~byte_mask) |
                                          (pwdata & byte_mask));
    end
  end

  assign irq = irq_q && rst_n;

  // Telemetry and loop signals other than the status bits belong to other units
  logic unused_inputs;
  assign unused_inputs = ^{telem_if.pwr_valid, telem_if.pwr_mw, telem_if.src_switch,
                           telem_if.temp_valid, telem_if.temp, telem_if.temp_raw,
                           telem_if.pt_reject, telem_if.tt_reject, telem_if.fallback,
                           therm_if.emergency_rise, therm_if.step_change,
                           therm_if.pd_req, loop_if.budget, loop_if.update, pprot[2:1],
                           span[SPAN_W-1:SET_INDEX_W]};

endmodule
