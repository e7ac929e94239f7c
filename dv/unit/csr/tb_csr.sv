module tb_csr;
  import aly_pkg::*;

  localparam int ERRCNT_COUNT = 11;
  localparam int WCL_COUNT = 4;
  localparam int IRQ_BITS = 6;
  localparam int MAX_MESSAGES = 10;

  // error counter indices
  localparam int CNT_ILLEGAL = 0;
  localparam int CNT_MISALIGN = 1;
  localparam int CNT_PMP = 2;
  localparam int CNT_RANGE = 3;
  localparam int CNT_ECC_CORRECTED = 4;
  localparam int CNT_ECC_UNCORRECTED = 5;
  localparam int CNT_SLVERR = 6;
  localparam int CNT_DECERR = 7;
  localparam int CNT_TIMEOUT = 8;
  localparam int CNT_WATCHDOG = 9;
  localparam int CNT_SUB_ERROR = 10;

  // interrupt bits
  localparam int IRQ_WATCHDOG = 0;
  localparam int IRQ_AXI_TIMEOUT = 1;
  localparam int IRQ_ECC_UNCORRECTED = 2;
  localparam int IRQ_ECC_CORRECTED = 3;
  localparam int IRQ_AXI_ERROR = 4;
  localparam int IRQ_SUB_ERROR = 5;

  localparam logic [APB_ADDR_W-1:0] REG_WCL_GATHER = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_WCL_SCATTER = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_WCL_SUB = 12'h088;
  localparam logic [APB_ADDR_W-1:0] REG_WCL_FAULT = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] REG_CYCLE_LO = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] REG_CYCLE_HI = 12'h0C4;
  localparam logic [APB_ADDR_W-1:0] REG_FMA_LO = 12'h0C8;
  localparam logic [APB_ADDR_W-1:0] REG_FMA_HI = 12'h0CC;
  localparam logic [APB_ADDR_W-1:0] REG_RETIRED_LO = 12'h0D0;
  localparam logic [APB_ADDR_W-1:0] REG_RETIRED_HI = 12'h0D4;

  typedef struct {
    logic [1:0] ctrl;
    logic [IRQ_BITS-1:0] irq_status;
    logic [IRQ_BITS-1:0] irq_enable;
    logic [31:0] wdog;
    logic [31:0] timeout;
    logic flog_valid;
    logic [3:0] flog_cause;
    logic [3:0] flog_src;
    logic [VL_W-1:0] flog_elem;
    logic [63:0] flog_addr;
    logic [VL_W:0] flog_written;
    logic [3:0] kept_cause;
    logic [3:0] kept_src;
    logic [VL_W-1:0] kept_elem;
    logic [63:0] kept_addr;
    logic [VL_W:0] kept_written;
    logic [31:0] errcnt[ERRCNT_COUNT];
    logic [31:0] wcl[WCL_COUNT];
    logic [63:0] cycles;
    logic [63:0] fma;
    logic [63:0] retired_low;
    logic [63:0] retired_high;
    logic [31:0] cycle_capture;
    logic [31:0] fma_capture;
    logic [31:0] retired_capture;
    logic [2:0] status;
  } model_t;

  logic clk;
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic pready;
  logic [APB_DATA_W-1:0] prdata;
  logic pslverr;
  mem_event_t mem_event;
  logic [TCM_BANKS-1:0] ecc_corrected;
  logic [TCM_BANKS-1:0] ecc_uncorrected;
  logic sub_error;
  logic sub_wait_valid;
  logic [15:0] sub_wait;
  logic result_fire;
  logic result_exc;
  logic [3:0] result_cause;
  logic [VL_W-1:0] result_vstart;
  logic [63:0] result_tval;
  fault_src_e result_src;
  logic [VL_W:0] result_written;
  logic result_valid;
  logic oldest_valid;
  logic [TAG_W-1:0] oldest_tag;
  logic found;
  logic [TAG_W-1:0] found_tag;
  fault_src_e found_src;
  logic found_store;
  logic fma_busy;
  logic quarantine;
  logic idle;
  logic store_drained;
  mem_ctrl_t ctrl;
  logic irq;

  // checker self-test: +inject=N corrupts what the testbench sees of the DUT
  int inject;
  logic dut_pready;
  logic [APB_DATA_W-1:0] dut_prdata;
  logic dut_pslverr;
  mem_ctrl_t dut_ctrl;
  logic dut_irq;
  int inject_cycle;

  always_comb begin
    pready = dut_pready;
    prdata = dut_prdata;
    pslverr = dut_pslverr;
    ctrl = dut_ctrl;
    irq = dut_irq;
    case (inject)
      1: if (paddr == REG_ERRCNT_BASE + 12'h18) prdata[0] = !prdata[0];
      2: if (inject_cycle % 50 == 7) pready = 0;
      3: irq = 0;
      4: ctrl.axi_timeout = dut_ctrl.axi_timeout + 1;
      5: pslverr = 0;
      6: if (paddr == REG_WCL_SUB) prdata = prdata >> 1;
      7: if (paddr == REG_FLOG_ELEM) prdata = 0;
      8: if (paddr == REG_CYCLE_LO && inject_cycle > 2000) prdata = prdata + 2;
      default: ;
    endcase
  end

  aly_csr u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_apb_psel       (psel),
      .i_apb_penable    (penable),
      .i_apb_pwrite     (pwrite),
      .i_apb_paddr      (paddr),
      .i_apb_pwdata     (pwdata),
      .i_apb_pstrb      (pstrb),
      .o_apb_pready     (dut_pready),
      .o_apb_prdata     (dut_prdata),
      .o_apb_pslverr    (dut_pslverr),
      .i_mem_event      (mem_event),
      .i_ecc_corrected  (ecc_corrected),
      .i_ecc_uncorrected(ecc_uncorrected),
      .i_sub_error      (sub_error),
      .i_sub_wait_valid (sub_wait_valid),
      .i_sub_wait       (sub_wait),
      .i_result_fire    (result_fire),
      .i_result_exc     (result_exc),
      .i_result_cause   (result_cause),
      .i_result_vstart  (result_vstart),
      .i_result_tval    (result_tval),
      .i_result_src     (result_src),
      .i_result_written (result_written),
      .i_result_valid   (result_valid),
      .i_oldest_valid   (oldest_valid),
      .i_oldest_tag     (oldest_tag),
      .i_found          (found),
      .i_found_tag      (found_tag),
      .i_found_src      (found_src),
      .i_found_store    (found_store),
      .i_fma_busy       (fma_busy),
      .i_quarantine     (quarantine),
      .i_idle           (idle),
      .i_store_drained  (store_drained),
      .o_ctrl           (dut_ctrl),
      .o_irq            (dut_irq)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int cycle;
  string test_name;
  int test_seed;
  int test_errors;
  int tests_passed;
  int tests_failed;
  string only_test;
  bit verbose;
  longint unsigned rng_state;

  bit fault_reported;
  cause_e fault_cause;
  logic [VL_W-1:0] fault_elem;
  logic [63:0] fault_addr;
  fault_src_e fault_src;
  logic [VL_W:0] fault_written;

  // fault report latency: the entry that is oldest, the cycles it has been oldest with no result
  // waiting, and the cycle its fault was detected
  bit latency_track;
  logic [TAG_W-1:0] latency_tag;
  int oldest_cycles;
  bit detected;
  longint detected_at;
  bit exc_shown;
  bit last_result_valid;
  bit last_result_exc;
  bit last_result_fire;
  bit last_oldest_valid;
  logic [TAG_W-1:0] last_oldest_tag;
  bit window_random;

  model_t model;
  model_t setup_model;
  model_t previous_model;
  logic [2:0] setup_status;
  bit waiting;
  int wait_states;
  int completion_cycle;
  int reads_checked;

  function automatic void seed_random(int seed);
    rng_state = 64'h2545_F491_4F6C_DD1D ^ (longint'(seed) * 64'h9E37_79B9_7F4A_7C15);
    if (rng_state == 0) rng_state = 1;
  endfunction

  function automatic int random_below(int n);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    if (n <= 0) return 0;
    return int'(rng_state % longint'(n));
  endfunction

  function automatic bit chance(int pct);
    return random_below(100) < pct;
  endfunction

  function automatic logic [31:0] random_word();
    return {16'(random_below(65536)), 16'(random_below(65536))};
  endfunction

  function automatic void fail(string message);
    if (test_errors < MAX_MESSAGES)
      $display("  FAIL %0s seed %0d cycle %0d: %0s", test_name, test_seed, cycle, message);
    test_errors++;
  endfunction

  // reference model
  function automatic void model_reset();
    model.ctrl = 2'b10;
    model.irq_status = '0;
    model.irq_enable = 6'h07;
    model.wdog = WDOG_BUDGET_RESET;
    model.timeout = AXI_TIMEOUT_RESET;
    model.flog_valid = 0;
    model.flog_cause = '0;
    model.flog_src = '0;
    model.flog_elem = '0;
    model.flog_addr = '0;
    model.flog_written = '0;
    model.kept_cause = '0;
    model.kept_src = '0;
    model.kept_elem = '0;
    model.kept_addr = '0;
    model.kept_written = '0;
    foreach (model.errcnt[k]) model.errcnt[k] = '0;
    foreach (model.wcl[k]) model.wcl[k] = '0;
    model.cycles = '0;
    model.fma = '0;
    model.retired_low = '0;
    model.retired_high = '0;
    model.cycle_capture = '0;
    model.fma_capture = '0;
    model.retired_capture = '0;
    latency_track = 0;
    oldest_cycles = 0;
    detected = 0;
    exc_shown = 0;
    last_result_valid = 0;
    last_result_exc = 0;
    last_result_fire = 0;
    last_oldest_valid = 0;
    last_oldest_tag = '0;
  endfunction

  // cycles from the port event of a fault to the memory pipeline's detection flag
  function automatic int detection_lag(fault_src_e source, logic store);
    if (source == FSRC_ECC) return store ? 4 : 3;
    if (source == FSRC_QUARANTINE) return store ? 2 : 3;
    if (source == FSRC_TIMEOUT) return 4;
    return 3;
  endfunction

  // The count runs from the later of the entry becoming oldest and its fault being detected to
  // the first cycle of its exception message, and the register keeps the worst. The detection
  // flag leaves a register in the memory pipeline, so it pairs with the window of the cycle before.
  function automatic void apply_fault_latency();
    bit first;
    bit waits;
    bit seen;
    longint now;
    longint seen_at;
    first = last_result_valid && last_result_exc && !exc_shown;
    exc_shown = last_result_valid && last_result_exc && !last_result_fire;
    waits = last_result_valid && !last_result_fire;
    now = longint'(cycle) - 1;
    seen = last_oldest_valid && found && found_tag == last_oldest_tag;
    seen_at = now - longint'(detection_lag(found_src, found_store));
    if (first) begin
      longint since;
      since = detected ? now - detected_at : longint'(oldest_cycles);
      if (since > longint'(oldest_cycles)) since = longint'(oldest_cycles);
      if (since > 65535) since = 65535;
      if (since > longint'(model.wcl[3])) model.wcl[3] = 32'(since);
      latency_track = 0;
      oldest_cycles = 0;
      detected = 0;
    end else if (last_oldest_valid && (!latency_track || last_oldest_tag != latency_tag)) begin
      latency_track = 1;
      latency_tag = last_oldest_tag;
      oldest_cycles = waits ? 0 : 1;
      detected = seen;
      detected_at = seen_at;
    end else begin
      if (last_oldest_valid && !waits) oldest_cycles++;
      if (!detected && seen) begin
        detected = 1;
        detected_at = seen_at;
      end
    end
    last_result_valid = result_valid;
    last_result_exc   = result_exc;
    last_result_fire  = result_fire;
    last_oldest_valid = oldest_valid;
    last_oldest_tag   = oldest_tag;
  endfunction

  function automatic bit is_mapped(logic [APB_ADDR_W-1:0] addr);
    logic [APB_ADDR_W-1:0] word;
    word = {addr[APB_ADDR_W-1:2], 2'b00};
    if (word <= REG_AXI_TIMEOUT) return 1'b1;
    if (word >= REG_FLOG_INFO && word <= REG_FLOG_WRITTEN) return 1'b1;
    if (word >= REG_ERRCNT_BASE && int'(word) < int'(REG_ERRCNT_BASE) + 4 * ERRCNT_COUNT)
      return 1'b1;
    if (word >= REG_WCL_BASE && int'(word) < int'(REG_WCL_BASE) + 4 * WCL_COUNT) return 1'b1;
    if (word >= REG_PERF_BASE && word <= REG_RETIRED_HI) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [31:0] register_value(model_t m, logic [APB_ADDR_W-1:0] addr);
    logic [APB_ADDR_W-1:0] word;
    word = {addr[APB_ADDR_W-1:2], 2'b00};
    if (word >= REG_ERRCNT_BASE && int'(word) < int'(REG_ERRCNT_BASE) + 4 * ERRCNT_COUNT)
      return m.errcnt[(word-REG_ERRCNT_BASE)/4];
    if (word >= REG_WCL_BASE && int'(word) < int'(REG_WCL_BASE) + 4 * WCL_COUNT)
      return m.wcl[(word-REG_WCL_BASE)/4];
    case (word)
      REG_ID: return ALY_ID_VALUE;
      REG_CTRL: return {30'b0, m.ctrl};
      REG_STATUS: return {29'b0, m.status};
      REG_IRQ_STATUS: return {26'b0, m.irq_status};
      REG_IRQ_ENABLE: return {26'b0, m.irq_enable};
      REG_WDOG_BUDGET: return m.wdog;
      REG_AXI_TIMEOUT: return m.timeout;
      REG_FLOG_INFO: return {20'b0, m.flog_src, m.flog_cause, 3'b0, m.flog_valid};
      REG_FLOG_ELEM: return 32'(m.flog_elem);
      REG_FLOG_ADDR_LO: return m.flog_addr[31:0];
      REG_FLOG_ADDR_HI: return m.flog_addr[63:32];
      REG_FLOG_WRITTEN: return 32'(m.flog_written);
      REG_CYCLE_LO: return m.cycles[31:0];
      REG_CYCLE_HI: return m.cycle_capture;
      REG_FMA_LO: return m.fma[31:0];
      REG_FMA_HI: return m.fma_capture;
      REG_RETIRED_LO: return m.retired_low[31:0];
      REG_RETIRED_HI: return m.retired_capture;
      default: return '0;
    endcase
  endfunction

  function automatic logic [31:0] merge_bytes(logic [31:0] old_value, logic [31:0] data,
                                              logic [3:0] strb);
    logic [31:0] value;
    value = old_value;
    for (int b = 0; b < 4; b++) if (strb[b]) value[b*8+:8] = data[b*8+:8];
    return value;
  endfunction

  function automatic void apply_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data,
                                      logic [3:0] strb);
    logic [APB_ADDR_W-1:0] word;
    word = {addr[APB_ADDR_W-1:2], 2'b00};
    if (word >= REG_ERRCNT_BASE && int'(word) < int'(REG_ERRCNT_BASE) + 4 * ERRCNT_COUNT) begin
      model.errcnt[(word-REG_ERRCNT_BASE)/4] = '0;
      return;
    end
    if (word >= REG_WCL_BASE && int'(word) < int'(REG_WCL_BASE) + 4 * WCL_COUNT) begin
      model.wcl[(word-REG_WCL_BASE)/4] = '0;
      return;
    end
    case (word)
      REG_CTRL: model.ctrl = 2'(merge_bytes({30'b0, model.ctrl}, data, strb));
      REG_IRQ_STATUS: model.irq_status &= ~data[IRQ_BITS-1:0];
      REG_IRQ_ENABLE:
      model.irq_enable = IRQ_BITS'(merge_bytes({26'b0, model.irq_enable}, data, strb));
      REG_WDOG_BUDGET: model.wdog = merge_bytes(model.wdog, data, strb);
      REG_AXI_TIMEOUT: model.timeout = merge_bytes(model.timeout, data, strb);
      REG_FLOG_INFO:
      if (data[0]) begin
        model.flog_valid = 0;
        model.flog_cause = '0;
        model.flog_src = '0;
        model.flog_elem = '0;
        model.flog_addr = '0;
        model.flog_written = '0;
      end
      REG_CYCLE_LO: begin
        model.cycles = '0;
        model.fma = '0;
        model.retired_low = '0;
        model.retired_high = '0;
        model.cycle_capture = '0;
        model.fma_capture = '0;
        model.retired_capture = '0;
      end
      default: ;
    endcase
  endfunction

  function automatic logic [31:0] saturate_add(logic [31:0] value, int amount);
    logic [32:0] sum;
    sum = {1'b0, value} + 33'(amount);
    return sum[32] ? '1 : sum[31:0];
  endfunction

  function automatic void count(int index, int events);
    model.errcnt[index] = saturate_add(model.errcnt[index], events);
  endfunction

  function automatic void count_one(int index, bit event_seen);
    count(index, event_seen ? 1 : 0);
  endfunction

  function automatic void apply_events();
    bit perf_enabled;
    perf_enabled = model.ctrl[1];

    count_one(CNT_ILLEGAL, result_fire && result_exc && result_cause == CAUSE_ILLEGAL);
    count_one(CNT_MISALIGN, mem_event.fault && mem_event.src == FSRC_MISALIGN);
    count_one(CNT_PMP, mem_event.fault && mem_event.src == FSRC_PMP);
    count_one(CNT_RANGE, mem_event.fault && mem_event.src == FSRC_RANGE);
    count(CNT_ECC_CORRECTED, $countones(ecc_corrected));
    count(CNT_ECC_UNCORRECTED, $countones(ecc_uncorrected));
    count_one(CNT_SLVERR, mem_event.slverr[0]);
    count_one(CNT_SLVERR, mem_event.slverr[1]);
    count_one(CNT_DECERR, mem_event.decerr[0]);
    count_one(CNT_DECERR, mem_event.decerr[1]);
    count_one(CNT_TIMEOUT, mem_event.axi_timeout);
    count_one(CNT_WATCHDOG, mem_event.watchdog);
    count_one(CNT_SUB_ERROR, sub_error);

    if (mem_event.watchdog) model.irq_status[IRQ_WATCHDOG] = 1;
    if (mem_event.axi_timeout) model.irq_status[IRQ_AXI_TIMEOUT] = 1;
    if (ecc_uncorrected != '0) model.irq_status[IRQ_ECC_UNCORRECTED] = 1;
    if (ecc_corrected != '0) model.irq_status[IRQ_ECC_CORRECTED] = 1;
    if (|{mem_event.slverr, mem_event.decerr}) model.irq_status[IRQ_AXI_ERROR] = 1;
    if (sub_error) model.irq_status[IRQ_SUB_ERROR] = 1;

    if (mem_event.gather_done && 32'(mem_event.idx_latency) > model.wcl[0])
      model.wcl[0] = 32'(mem_event.idx_latency);
    if (mem_event.scatter_done && 32'(mem_event.idx_latency) > model.wcl[1])
      model.wcl[1] = 32'(mem_event.idx_latency);
    if (sub_wait_valid && 32'(sub_wait) > model.wcl[2]) model.wcl[2] = 32'(sub_wait);
    apply_fault_latency();

    // every field of the log comes from the result message, never from a fault report
    if (result_fire && result_exc && !model.flog_valid) begin
      model.flog_valid = 1;
      model.flog_cause = result_cause;
      model.flog_src = result_src;
      model.flog_elem  = result_vstart;
      model.flog_addr  = result_tval;
      model.flog_written = result_written;
      model.kept_cause = model.flog_cause;
      model.kept_src = model.flog_src;
      model.kept_elem = model.flog_elem;
      model.kept_addr = model.flog_addr;
      model.kept_written = model.flog_written;
    end

    if (perf_enabled) begin
      model.cycles++;
      if (fma_busy) model.fma++;
      if (result_fire && !result_exc) model.retired_low++;
      if (result_fire) model.retired_high++;
    end
  endfunction

  function automatic bit is_perf_low(logic [APB_ADDR_W-1:0] word);
    return word == REG_CYCLE_LO || word == REG_FMA_LO || word == REG_RETIRED_LO;
  endfunction

  // a read may show the registers as they were in its setup or in its access cycle
  function automatic void check_read(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    logic [APB_ADDR_W-1:0] word;
    logic [31:0] at_setup;
    logic [31:0] at_access;
    word = {addr[APB_ADDR_W-1:2], 2'b00};
    reads_checked++;
    if (!is_mapped(addr)) begin
      if (data != '0) fail($sformatf("unmapped 0x%03h read %08h, expected 0", addr, data));
      return;
    end
    at_setup  = register_value(setup_model, addr);
    at_access = register_value(model, addr);
    if (word == REG_STATUS) begin
      if (data != {29'b0, setup_status} && data != {29'b0, model.status})
        fail($sformatf(
             "STATUS read %08h, inputs were %03b in setup and %03b in access",
             data,
             setup_status,
             model.status
             ));
      return;
    end
    if (is_perf_low(word)) begin
      longint low;
      longint high;
      low  = longint'(at_setup) - 1;
      high = longint'(at_access) + 1;
      if (word == REG_RETIRED_LO) begin
        low  = longint'(setup_model.retired_low[31:0]) - 1;
        high = longint'(model.retired_high[31:0]) + 1;
      end
      if (longint'(data) < low || longint'(data) > high)
        fail($sformatf("0x%03h read %0d, expected %0d..%0d", addr, data, low, high));
      return;
    end
    if (data == at_setup || data == at_access) return;

    // after a clear the log fields may keep their old values, checked by the fault log test
    if (word >= REG_FLOG_INFO && word <= REG_FLOG_WRITTEN && !model.flog_valid) begin
      model_t kept;
      kept = model;
      kept.flog_cause = model.kept_cause;
      kept.flog_src = model.kept_src;
      kept.flog_elem = model.kept_elem;
      kept.flog_addr = model.kept_addr;
      kept.flog_written = model.kept_written;
      if (data == register_value(kept, addr)) return;
    end
    fail($sformatf("0x%03h read %08h, expected %08h", addr, data, at_access));
  endfunction

  // every cycle: reset, APB access phase, outputs, then the model steps
  always @(negedge clk) begin
    inject_cycle = cycle;
    #1;
    model.status = {store_drained, idle, quarantine};
    if (!rst_n) begin
      if (pready) fail("PREADY high in reset");
      model_reset();
      previous_model = model;
    end else begin
      if (ctrl.posted_writes != model.ctrl[0] || ctrl.wdog_budget != model.wdog ||
          ctrl.axi_timeout != model.timeout)
        fail($sformatf(
             "o_ctrl posted %0d budget %0d timeout %0d, registers hold %0d %0d %0d",
             ctrl.posted_writes,
             ctrl.wdog_budget,
             ctrl.axi_timeout,
             model.ctrl[0],
             model.wdog,
             model.timeout
             ));
      if (irq != |(model.irq_status & model.irq_enable) &&
          irq != |(previous_model.irq_status & previous_model.irq_enable))
        fail($sformatf(
             "o_irq %0d with IRQ_STATUS %02h and IRQ_ENABLE %02h",
             irq,
             model.irq_status,
             model.irq_enable
             ));
      previous_model = model;
      if (psel && !penable) begin
        setup_model  = model;
        setup_status = model.status;
      end
      // one wait state: PREADY low in the first access-phase cycle, high in the second
      if (psel && penable && pready && !waiting)
        fail($sformatf("PREADY high in the first access-phase cycle to 0x%03h", paddr));
      if (psel && penable && !pready && waiting)
        fail($sformatf("PREADY low in the second access-phase cycle to 0x%03h", paddr));
      if (psel && penable && !pready && !waiting) wait_states++;
      if (psel && penable && pready) completion_cycle = cycle;
      waiting = psel && penable && !pready;
      if (psel && penable && pready) begin
        if (pslverr != !is_mapped(paddr))
          fail($sformatf("PSLVERR %0d on %0s 0x%03h", pslverr, pwrite ? "write" : "read", paddr));
        if (!pwrite) check_read(paddr, prdata);
        if (verbose)
          $display(
              "  %0d: %0s 0x%03h data %08h strb %b slverr %0d",
              cycle,
              pwrite ? "write" : "read",
              paddr,
              pwrite ? pwdata : prdata,
              pstrb,
              pslverr
          );
      end
      if (psel && penable && pready && !pwrite && is_perf_low({paddr[APB_ADDR_W-1:2], 2'b00})) begin
        model.cycle_capture = model.cycles[63:32];
        model.fma_capture = model.fma[63:32];
        model.retired_capture = model.retired_low[63:32];
      end
      apply_events();
      if (psel && penable && pready && pwrite) apply_write(paddr, pwdata, pstrb);
    end
    cycle++;
  end

  // stimulus
  task automatic next_cycle();
    @(negedge clk);
  endtask

  function automatic void quiet_inputs();
    mem_event = '0;
    ecc_corrected = '0;
    ecc_uncorrected = '0;
    sub_error = 0;
    sub_wait_valid = 0;
    sub_wait = '0;
    result_fire = 0;
    result_exc = 0;
    result_cause = '0;
    result_vstart = '0;
    result_tval = '0;
    result_src = FSRC_NONE;
    result_written = '0;
    result_valid = 0;
    found = 0;
    found_tag = '0;
    found_src = FSRC_NONE;
    found_store = 0;
    fma_busy = 0;
  endfunction

  function automatic void apb_idle();
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 12'(random_below(4096));
    pwdata = random_word();
    pstrb = 4'(random_below(16));
  endfunction

  // one transfer, leaving the bus idle unless another transfer follows at once
  task automatic apb(bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] data = '0,
                     logic [3:0] strb = 4'hF, output logic [31:0] read_data);
    int waited;
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : random_word();
    pstrb = write ? strb : 4'h0;
    next_cycle();
    penable = 1;
    waited  = 0;
    #1;
    while (!pready && waited < 4) begin
      next_cycle();
      #1;
      waited++;
    end
    read_data = prdata;
    next_cycle();
    apb_idle();
  endtask

  // ends the access phase set up by the caller once PREADY is high
  task automatic complete_access();
    int waited;
    waited = 0;
    #1;
    while (!pready && waited < 4) begin
      next_cycle();
      #1;
      waited++;
    end
    next_cycle();
  endtask

  task automatic write_reg(logic [APB_ADDR_W-1:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] ignored;
    apb(1, addr, data, strb, ignored);
  endtask

  task automatic read_reg(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    apb(0, addr, '0, 4'h0, data);
  endtask

  // reads are checked against the model by the monitor, this also checks a stated value
  task automatic expect_reg(logic [APB_ADDR_W-1:0] addr, logic [31:0] value, string what);
    logic [31:0] data;
    read_reg(addr, data);
    if (data != value)
      fail($sformatf("%0s: 0x%03h read %08h, expected %08h", what, addr, data, value));
  endtask

  task automatic idle_cycles(int count);
    repeat (count) next_cycle();
  endtask

  task automatic reset_dut(int count);
    rst_n = 0;
    idle_cycles(count);
    rst_n = 1;
  endtask

  task automatic begin_test(string name, int seed);
    test_name   = name;
    test_seed   = seed;
    test_errors = 0;
    wait_states = 0;
    seed_random(seed);
    quiet_inputs();
    apb_idle();
    quarantine = 0;
    idle = 1;
    store_drained = 1;
    window_random = 0;
    oldest_valid = 0;
    oldest_tag = '0;
    reset_dut(3);
  endtask

  task automatic end_test();
    idle_cycles(2);
    if (wait_states > 1) $display("  %0d access phases began with PREADY low", wait_states);
    if (test_errors == 0) begin
      tests_passed++;
      $display("PASS %0s seed %0d", test_name, test_seed);
    end else begin
      tests_failed++;
      $display("FAIL %0s seed %0d (%0d mismatches)", test_name, test_seed, test_errors);
    end
  endtask

  function automatic bit wanted(string name);
    return only_test == "" || only_test == name;
  endfunction

  task automatic pulse(string which, int value = 0);
    case (which)
      "illegal": begin
        result_fire = 1;
        result_exc = 1;
        result_cause = CAUSE_ILLEGAL;
        result_vstart = VL_W'(value);
        result_tval = 64'h0000_0000_0000_5057;
        result_src = FSRC_ILLEGAL;
      end
      "misalign": begin
        mem_event.fault = 1;
        mem_event.src   = FSRC_MISALIGN;
      end
      "pmp": begin
        mem_event.fault = 1;
        mem_event.src   = FSRC_PMP;
      end
      "range": begin
        mem_event.fault = 1;
        mem_event.src   = FSRC_RANGE;
      end
      "ecc_corrected": ecc_corrected[value%TCM_BANKS] = 1;
      "ecc_uncorrected": ecc_uncorrected[value%TCM_BANKS] = 1;
      "slverr": mem_event.slverr = 1;
      "decerr": mem_event.decerr = 1;
      "timeout": mem_event.axi_timeout = 1;
      "watchdog": mem_event.watchdog = 1;
      "sub_error": sub_error = 1;
      "gather": begin
        mem_event.gather_done = 1;
        mem_event.idx_latency = 16'(value);
      end
      "scatter": begin
        mem_event.scatter_done = 1;
        mem_event.idx_latency  = 16'(value);
      end
      "sub_wait": begin
        sub_wait_valid = 1;
        sub_wait = 16'(value);
      end
      "fault_lat": begin
        fault_after(value);
        return;
      end
      "retire": result_fire = 1;
      default: $fatal(1, "unknown event %0s", which);
    endcase
    next_cycle();
    quiet_inputs();
  endtask

  // an entry whose fault was known before it became oldest is oldest for the given cycles,
  // then traps
  task automatic fault_after(int cycles);
    oldest_valid = 1;
    oldest_tag   = TAG_W'(random_below(WINDOW));
    idle_cycles(cycles);
    oldest_valid = 0;
    result_valid = 1;
    result_exc   = 1;
    result_fire  = 1;
    next_cycle();
    quiet_inputs();
  endtask

  // the window's oldest entry and the memory pipeline's detection flag wander at random
  always @(negedge clk) begin
    #0.5;
    if (window_random) begin
      if (chance(10)) begin
        oldest_valid = chance(80);
        oldest_tag   = chance(70) ? oldest_tag + TAG_W'(1) : TAG_W'(random_below(WINDOW));
      end
      found = chance(10);
      found_tag = chance(70) ? oldest_tag : TAG_W'(random_below(WINDOW));
      found_src = fault_src_e'(random_range_src());
      found_store = chance(50);
    end
  end

  function automatic logic [APB_ADDR_W-1:0] errcnt_addr(int index);
    return REG_ERRCNT_BASE + APB_ADDR_W'(4 * index);
  endfunction

  task automatic read_all();
    logic [31:0] data;
    for (int word = 0; word < 'h0E0; word += 4) read_reg(APB_ADDR_W'(word), data);
  endtask

  // tests
  task automatic test_reset_values();
    begin_test("reset_values", 1);
    expect_reg(REG_ID, 32'h414C_5901, "ID");
    expect_reg(REG_CTRL, 32'h0000_0002, "CTRL reset");
    expect_reg(REG_STATUS, 32'h0000_0006, "STATUS with idle and store drained");
    expect_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS reset");
    expect_reg(REG_IRQ_ENABLE, 32'h0000_0007, "IRQ_ENABLE reset");
    expect_reg(REG_WDOG_BUDGET, 32'd4096, "WDOG_BUDGET reset");
    expect_reg(REG_AXI_TIMEOUT, 32'd1024, "AXI_TIMEOUT reset");
    for (int word = 'h020; word <= 'h030; word += 4)
      expect_reg(APB_ADDR_W'(word), 0, "fault log reset");
    for (int k = 0; k < ERRCNT_COUNT; k++) expect_reg(errcnt_addr(k), 0, "ERRCNT reset");
    for (int word = 'h080; word <= 'h08C; word += 4) expect_reg(APB_ADDR_W'(word), 0, "WCL reset");
    expect_reg(REG_CYCLE_HI, 0, "CYCLE_HI reset");
    expect_reg(REG_FMA_LO, 0, "FMA_BUSY_LO reset");
    expect_reg(REG_FMA_HI, 0, "FMA_BUSY_HI reset");
    expect_reg(REG_RETIRED_LO, 0, "RETIRED_LO reset");
    expect_reg(REG_RETIRED_HI, 0, "RETIRED_HI reset");
    if (ctrl.posted_writes != 0 || ctrl.wdog_budget != 4096 || ctrl.axi_timeout != 1024)
      fail("o_ctrl differs from the reset values");
    if (irq) fail("o_irq high after reset");
    end_test();
  endtask

  task automatic test_access_types();
    logic [31:0] data;
    begin_test("access_types", 2);

    // read-write with byte strobes
    write_reg(REG_WDOG_BUDGET, 32'hA1B2_C3D4);
    expect_reg(REG_WDOG_BUDGET, 32'hA1B2_C3D4, "WDOG_BUDGET full write");
    write_reg(REG_WDOG_BUDGET, 32'h1122_3344, 4'b0101);
    expect_reg(REG_WDOG_BUDGET, 32'hA122_C344, "WDOG_BUDGET bytes 0 and 2");
    write_reg(REG_AXI_TIMEOUT, 32'h0000_0040);
    expect_reg(REG_AXI_TIMEOUT, 32'h0000_0040, "AXI_TIMEOUT");
    write_reg(REG_AXI_TIMEOUT, 32'hFFFF_FFFF, 4'b1000);
    expect_reg(REG_AXI_TIMEOUT, 32'hFF00_0040, "AXI_TIMEOUT byte 3");
    idle_cycles(1);
    if (ctrl.wdog_budget != 32'hA122_C344 || ctrl.axi_timeout != 32'hFF00_0040)
      fail("o_ctrl does not follow WDOG_BUDGET and AXI_TIMEOUT");
    write_reg(REG_CTRL, 32'hFFFF_FFFF);
    expect_reg(REG_CTRL, 32'h3, "CTRL implemented bits");
    idle_cycles(1);
    if (!ctrl.posted_writes) fail("o_ctrl.posted_writes not set by CTRL bit 0");
    write_reg(REG_CTRL, 32'h0, 4'b0000);
    expect_reg(REG_CTRL, 32'h3, "CTRL write without strobes");
    write_reg(REG_CTRL, 32'h0);
    expect_reg(REG_CTRL, 32'h0, "CTRL cleared");
    write_reg(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    expect_reg(REG_IRQ_ENABLE, 32'h3F, "IRQ_ENABLE implemented bits");
    write_reg(REG_IRQ_ENABLE, 32'h0, 4'b1110);
    expect_reg(REG_IRQ_ENABLE, 32'h3F, "IRQ_ENABLE byte 0 not strobed");

    // read-only registers ignore writes without error
    write_reg(REG_ID, 32'h0);
    expect_reg(REG_ID, ALY_ID_VALUE, "ID after a write");
    write_reg(REG_STATUS, 32'h0);
    expect_reg(REG_STATUS, 32'h6, "STATUS after a write");
    for (int word = 'h024; word <= 'h030; word += 4) begin
      write_reg(APB_ADDR_W'(word), 32'hFFFF_FFFF);
      expect_reg(APB_ADDR_W'(word), 0, "fault log after a write");
    end
    write_reg(REG_CYCLE_HI, 32'hFFFF_FFFF);
    write_reg(REG_FMA_LO, 32'hFFFF_FFFF);
    write_reg(REG_FMA_HI, 32'hFFFF_FFFF);
    write_reg(REG_RETIRED_LO, 32'hFFFF_FFFF);
    write_reg(REG_RETIRED_HI, 32'hFFFF_FFFF);
    read_all();

    // address bits 1:0 are ignored
    read_reg(REG_ID | 12'h3, data);
    if (data != ALY_ID_VALUE) fail($sformatf("ID at 0x003 read %08h", data));
    write_reg(REG_WDOG_BUDGET | 12'h2, 32'h0000_1234);
    expect_reg(REG_WDOG_BUDGET, 32'h0000_1234, "WDOG_BUDGET written at 0x016");
    end_test();
  endtask

  task automatic test_unmapped();
    logic [31:0] data;
    int unmapped;
    begin_test("unmapped", 3);
    unmapped = 0;
    for (int word = 0; word < 4096; word += 4) begin
      read_reg(APB_ADDR_W'(word), data);
      if (!is_mapped(APB_ADDR_W'(word))) unmapped++;
    end
    for (int word = 0; word < 4096; word += 4)
      if (!is_mapped(APB_ADDR_W'(word))) write_reg(APB_ADDR_W'(word), random_word());
    read_all();
    $display("  %0d unmapped word offsets checked", unmapped);
    end_test();
  endtask

  task automatic test_events();
    string names[11];
    names = '{
        "illegal",
        "misalign",
        "pmp",
        "range",
        "ecc_corrected",
        "ecc_uncorrected",
        "slverr",
        "decerr",
        "timeout",
        "watchdog",
        "sub_error"
    };
    begin_test("error_events", 4);
    for (int k = 0; k < ERRCNT_COUNT; k++) begin
      for (int n = 1; n <= 3; n++) begin
        pulse(names[k], 3 * n + k);
        idle_cycles(1);
        expect_reg(errcnt_addr(k), n, $sformatf("ERRCNT[%0d] after %0d %0s events", k, n, names[k]
                   ));
      end
      read_all();
    end

    // back-to-back events count one each
    for (int k = 0; k < ERRCNT_COUNT; k++) begin
      for (int n = 0; n < 5; n++) begin
        case (k)
          CNT_ILLEGAL: begin
            result_fire  = 1;
            result_exc   = 1;
            result_cause = CAUSE_ILLEGAL;
          end
          CNT_MISALIGN: begin
            mem_event.fault = 1;
            mem_event.src   = FSRC_MISALIGN;
          end
          CNT_PMP: begin
            mem_event.fault = 1;
            mem_event.src   = FSRC_PMP;
          end
          CNT_RANGE: begin
            mem_event.fault = 1;
            mem_event.src   = FSRC_RANGE;
          end
          CNT_ECC_CORRECTED: ecc_corrected = TCM_BANKS'(1) << n;
          CNT_ECC_UNCORRECTED: ecc_uncorrected = TCM_BANKS'(1) << (7 - n);
          CNT_SLVERR: mem_event.slverr = 1;
          CNT_DECERR: mem_event.decerr = 1;
          CNT_TIMEOUT: mem_event.axi_timeout = 1;
          CNT_WATCHDOG: mem_event.watchdog = 1;
          default: sub_error = 1;
        endcase
        next_cycle();
      end
      quiet_inputs();
      idle_cycles(1);
      expect_reg(errcnt_addr(k), 8, $sformatf("ERRCNT[%0d] after 5 more consecutive events", k));
    end

    // several banks in one cycle count one event each
    ecc_corrected = 8'b1011_0001;
    next_cycle();
    ecc_corrected   = 8'b1111_1111;
    ecc_uncorrected = 8'b0100_0010;
    next_cycle();
    quiet_inputs();
    idle_cycles(1);
    expect_reg(errcnt_addr(CNT_ECC_CORRECTED), 8 + 4 + 8,
               "ERRCNT[4] after 12 bank events in two cycles");
    expect_reg(errcnt_addr(CNT_ECC_UNCORRECTED), 8 + 2,
               "ERRCNT[5] after 2 bank events in one cycle");

    // a write clears one counter whatever the data
    write_reg(errcnt_addr(CNT_PMP), 32'h1234_5678);
    expect_reg(errcnt_addr(CNT_PMP), 0, "ERRCNT[2] after a write");
    expect_reg(errcnt_addr(CNT_RANGE), 8, "ERRCNT[3] untouched by the write to ERRCNT[2]");

    // fault reports of AXI, ECC and watchdog sources are counted by their own event inputs
    for (int source = int'(FSRC_ECC); source <= int'(FSRC_QUARANTINE); source++) begin
      mem_event.fault = 1;
      mem_event.src   = fault_src_e'(source);
      next_cycle();
      quiet_inputs();
    end
    read_all();
    end_test();
  endtask

  task automatic test_irq();
    string event_of[6];
    event_of = '{"watchdog", "timeout", "ecc_uncorrected", "ecc_corrected", "slverr", "sub_error"};
    begin_test("interrupts", 5);
    for (int b = 0; b < IRQ_BITS; b++) begin
      pulse(event_of[b]);
      idle_cycles(2);
      expect_reg(REG_IRQ_STATUS, 32'(1) << b, $sformatf("IRQ_STATUS after %0s", event_of[b]));
      idle_cycles(1);
      if (irq != (b < 3)) fail($sformatf("o_irq %0d with only IRQ_STATUS bit %0d set", irq, b));
      write_reg(REG_IRQ_STATUS, 32'(1) << b);
      expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS after write-one-to-clear");
      idle_cycles(1);
      if (irq) fail("o_irq high after IRQ_STATUS cleared");
    end
    pulse("decerr");
    idle_cycles(1);
    expect_reg(REG_IRQ_STATUS, 32'h10, "IRQ_STATUS after DECERR");

    // enable and write-one-to-clear per bit
    pulse("sub_error");
    pulse("watchdog");
    idle_cycles(2);
    write_reg(REG_IRQ_ENABLE, 32'h20);
    idle_cycles(2);
    if (!irq) fail("o_irq low with SUB_ERROR enabled and set");
    write_reg(REG_IRQ_STATUS, 32'h0F);
    expect_reg(REG_IRQ_STATUS, 32'h30, "IRQ_STATUS after clearing bits 3:0");
    write_reg(REG_IRQ_ENABLE, 32'h01);
    idle_cycles(2);
    if (irq) fail("o_irq high with only disabled bits set");
    write_reg(REG_IRQ_STATUS, 32'h0);
    expect_reg(REG_IRQ_STATUS, 32'h30, "IRQ_STATUS after writing zero");
    write_reg(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS after clearing all");
    end_test();
  endtask

  task automatic fault_report(fault_src_e source, cause_e cause, int element, logic [63:0] addr,
                              int written);
    mem_event.fault = 1;
    mem_event.src = source;
    next_cycle();
    quiet_inputs();
    idle_cycles(3);
    result_fire = 1;
    result_exc = 1;
    result_cause = cause;
    result_src = source;
    result_vstart = VL_W'(element);
    result_tval = addr;
    result_written = (VL_W + 1)'(written);
    next_cycle();
    quiet_inputs();
    idle_cycles(1);
  endtask

  task automatic test_fault_log();
    logic [31:0] data;
    begin_test("fault_log", 6);

    // first fault is kept
    fault_report(FSRC_PMP, CAUSE_STORE_ACCESS, 37, 64'h0000_0012_3456_789C, 5);
    expect_reg(REG_FLOG_INFO, {20'b0, 4'(FSRC_PMP), 4'(CAUSE_STORE_ACCESS), 4'b0001}, "FLOG_INFO");
    expect_reg(REG_FLOG_ELEM, 37, "FLOG_ELEM");
    expect_reg(REG_FLOG_ADDR_LO, 32'h3456_789C, "FLOG_ADDR_LO");
    expect_reg(REG_FLOG_ADDR_HI, 32'h0000_0012, "FLOG_ADDR_HI");
    expect_reg(REG_FLOG_WRITTEN, 5, "FLOG_WRITTEN");
    fault_report(FSRC_SLVERR, CAUSE_LOAD_ACCESS, 3, 64'h0000_0000_8000_0000, 0);
    pulse("illegal", 9);
    idle_cycles(1);
    expect_reg(REG_FLOG_INFO, {20'b0, 4'(FSRC_PMP), 4'(CAUSE_STORE_ACCESS), 4'b0001},
               "FLOG_INFO after later faults");
    expect_reg(REG_FLOG_ELEM, 37, "FLOG_ELEM after later faults");

    // writing zero keeps the log, writing one clears it
    write_reg(REG_FLOG_INFO, 32'hFFFF_FFFE);
    expect_reg(REG_FLOG_INFO, {20'b0, 4'(FSRC_PMP), 4'(CAUSE_STORE_ACCESS), 4'b0001},
               "FLOG_INFO after writing 0 to bit 0");
    write_reg(REG_FLOG_INFO, 32'h1);
    read_all();
    expect_reg(REG_FLOG_INFO, 0, "FLOG_INFO after clear");
    expect_reg(REG_FLOG_ELEM, 0, "FLOG_ELEM after clear");
    expect_reg(REG_FLOG_ADDR_LO, 0, "FLOG_ADDR_LO after clear");
    expect_reg(REG_FLOG_WRITTEN, 0, "FLOG_WRITTEN after clear");

    // an illegal instruction
    pulse("illegal", 0);
    idle_cycles(1);
    expect_reg(REG_FLOG_INFO, {20'b0, 4'(FSRC_ILLEGAL), 4'(CAUSE_ILLEGAL), 4'b0001},
               "FLOG_INFO for an illegal instruction");
    expect_reg(REG_FLOG_ADDR_LO, 32'h5057, "FLOG_ADDR_LO holds tval of the illegal instruction");
    write_reg(REG_FLOG_INFO, 32'h1);

    // a fault that never reaches the result channel is not logged
    mem_event.fault = 1;
    mem_event.src   = FSRC_MISALIGN;
    next_cycle();
    quiet_inputs();
    idle_cycles(4);
    read_reg(REG_FLOG_INFO, data);
    if (data[0]) fail("FLOG_INFO.VALID set by a fault report without a result");

    // an older illegal instruction reported after that
    pulse("illegal", 2);
    idle_cycles(1);
    expect_reg(REG_FLOG_INFO, {20'b0, 4'(FSRC_ILLEGAL), 4'(CAUSE_ILLEGAL), 4'b0001},
               "FLOG_INFO for an illegal instruction after an unreported fault");
    expect_reg(REG_FLOG_WRITTEN, 0, "FLOG_WRITTEN for an illegal instruction");
    write_reg(REG_FLOG_INFO, 32'h1);

    // each source and a large written count
    for (int source = int'(FSRC_MISALIGN); source <= int'(FSRC_QUARANTINE); source++) begin
      fault_report(fault_src_e'(source),
                   source == int'(FSRC_MISALIGN) ? CAUSE_STORE_MISALIGN : CAUSE_STORE_ACCESS, 511, {
                   32'hCAFE_0000 + 32'(source), 32'h0000_1000}, may_write(fault_src_e'(source)
                   ) ? VLMAX_MAX : 0);
      read_all();
      write_reg(REG_FLOG_INFO, 32'h1);
    end

    // a fault report flushed before reaching the result channel leaves no trace in the next log
    mem_event.fault = 1;
    mem_event.src = FSRC_WATCHDOG;
    next_cycle();
    quiet_inputs();
    idle_cycles(3);
    write_reg(REG_FLOG_INFO, 32'h1);
    fault_report(FSRC_PMP, CAUSE_LOAD_ACCESS, 6, 64'h0000_0000_2000_0040, 2);
    expect_reg(REG_FLOG_INFO, {20'b0, 4'(FSRC_PMP), 4'(CAUSE_LOAD_ACCESS), 4'b0001},
               "FLOG_INFO after an earlier flushed fault report");
    expect_reg(REG_FLOG_WRITTEN, 2, "FLOG_WRITTEN after an earlier flushed fault report");
    write_reg(REG_FLOG_INFO, 32'h1);

    // a younger fault reported between the trap's own report and its result
    for (int gap = 0; gap < 4; gap++) begin
      mem_event.fault = 1;
      mem_event.src = FSRC_WATCHDOG;
      next_cycle();
      quiet_inputs();
      mem_event.fault = 1;
      mem_event.src = FSRC_ECC;
      if (gap == 0) begin
        result_fire = 1;
        result_exc = 1;
        result_cause = CAUSE_STORE_ACCESS;
        result_src = FSRC_WATCHDOG;
        result_vstart = 10'd17;
        result_written = 11'd3;
      end
      next_cycle();
      quiet_inputs();
      idle_cycles(gap);
      if (gap != 0) begin
        result_fire = 1;
        result_exc = 1;
        result_cause = CAUSE_STORE_ACCESS;
        result_src = FSRC_WATCHDOG;
        result_vstart = 10'd17;
        result_written = 11'd3;
        next_cycle();
        quiet_inputs();
      end
      idle_cycles(1);
      expect_reg(REG_FLOG_INFO, {20'b0, 4'(FSRC_WATCHDOG), 4'(CAUSE_STORE_ACCESS), 4'b0001},
                 $sformatf("FLOG_INFO with a younger report %0d cycles before the result", gap));
      expect_reg(REG_FLOG_ELEM, 17, "FLOG_ELEM with a younger report before the result");
      expect_reg(REG_FLOG_ADDR_LO, 0, "FLOG_ADDR_LO with a younger report before the result");
      expect_reg(REG_FLOG_WRITTEN, 3, "FLOG_WRITTEN with a younger report before the result");
      write_reg(REG_FLOG_INFO, 32'h1);
    end

    // results without exceptions log nothing
    pulse("retire");
    pulse("retire");
    idle_cycles(1);
    read_reg(REG_FLOG_INFO, data);
    if (data[0]) fail("FLOG_INFO.VALID set by results without exceptions");
    end_test();
  endtask

  task automatic test_wcl();
    string names[4];
    names = '{"gather", "scatter", "sub_wait", "fault_lat"};
    begin_test("worst_case_latency", 7);
    for (int k = 0; k < WCL_COUNT; k++) begin
      pulse(names[k], 100);
      pulse(names[k], 40);
      idle_cycles(1);
      expect_reg(REG_WCL_BASE + APB_ADDR_W'(4 * k), 100, $sformatf("WCL[%0d] keeps the maximum", k
                 ));
      pulse(names[k], 65535);
      idle_cycles(1);
      expect_reg(REG_WCL_BASE + APB_ADDR_W'(4 * k), 65535, $sformatf("WCL[%0d] at 65535", k));
      read_all();
      write_reg(REG_WCL_BASE + APB_ADDR_W'(4 * k), 32'hDEAD_BEEF);
      expect_reg(REG_WCL_BASE + APB_ADDR_W'(4 * k), 0, $sformatf("WCL[%0d] after a write", k));
      pulse(names[k], 7);
      idle_cycles(1);
      expect_reg(REG_WCL_BASE + APB_ADDR_W'(4 * k), 7, $sformatf("WCL[%0d] after clear", k));
    end

    // a latency value without its valid bit is no sample
    mem_event.idx_latency = 16'd900;
    sub_wait = 16'd900;
    oldest_valid = 1;
    oldest_tag = TAG_W'(3);
    found = 1;
    found_tag = TAG_W'(3);
    found_src = FSRC_SLVERR;
    idle_cycles(3);
    quiet_inputs();
    oldest_valid = 0;
    read_all();
    end_test();
  endtask

  // an exception message presented for one cycle and taken at once
  task automatic trap_message();
    oldest_valid = 0;
    result_valid = 1;
    result_exc   = 1;
    result_fire  = 1;
    next_cycle();
    quiet_inputs();
  endtask

  task automatic detect(logic [TAG_W-1:0] tag, fault_src_e source, logic store);
    found = 1;
    found_tag = tag;
    found_src = source;
    found_store = store;
    next_cycle();
    quiet_inputs();
  endtask

  task automatic expect_fault_latency(int value, string what);
    idle_cycles(2);
    expect_reg(REG_WCL_FAULT, 32'(value), what);
    write_reg(REG_WCL_FAULT, 0);
  endtask

  task automatic test_fault_latency();
    begin_test("fault_latency", 12);

    // a fault that is never flagged while its entry is oldest counts from becoming oldest
    oldest_valid = 1;
    oldest_tag   = 4'd5;
    idle_cycles(6);
    trap_message();
    expect_fault_latency(6, "fault known at dispatch");

    // Detection while oldest counts back to the port event by its lag. The flag leaves a
    // register, so the detection itself lies a cycle before the flag is seen here.
    oldest_valid = 1;
    oldest_tag   = 4'd6;
    idle_cycles(20);
    detect(4'd6, FSRC_SLVERR, 0);
    idle_cycles(10);
    trap_message();
    expect_fault_latency(3 + 12, "SLVERR detected while oldest");

    // the lag of each source and direction
    oldest_valid = 1;
    oldest_tag   = 4'd7;
    idle_cycles(30);
    detect(4'd7, FSRC_ECC, 1);
    idle_cycles(4);
    trap_message();
    expect_fault_latency(4 + 6, "store double-bit error");
    oldest_valid = 1;
    oldest_tag   = 4'd8;
    idle_cycles(30);
    detect(4'd8, FSRC_QUARANTINE, 1);
    trap_message();
    expect_fault_latency(2 + 2, "store refused in quarantine");

    // an entry detected before it became oldest counts from becoming oldest, and a younger
    // entry's detection leaves the oldest to its own fault
    oldest_valid = 1;
    oldest_tag   = 4'd9;
    detect(4'd10, FSRC_DECERR, 0);
    idle_cycles(10);
    oldest_tag = 4'd10;
    idle_cycles(25);
    trap_message();
    expect_fault_latency(25, "detected while younger");
    oldest_valid = 1;
    oldest_tag   = 4'd11;
    detect(4'd12, FSRC_DECERR, 0);
    idle_cycles(32);
    trap_message();
    expect_fault_latency(33, "younger detection ignored");

    // cycles in which an older result waits do not count, the one it is taken in does
    oldest_valid = 1;
    oldest_tag   = 4'd13;
    result_valid = 1;
    idle_cycles(10);
    result_fire = 1;
    next_cycle();
    result_valid = 0;
    result_fire  = 0;
    idle_cycles(4);
    trap_message();
    expect_fault_latency(5, "older result waiting");

    // both counts stop at their largest value
    oldest_valid = 1;
    oldest_tag   = 4'd15;
    idle_cycles(4);
    detect(4'd15, FSRC_SLVERR, 0);
    idle_cycles(70000);
    trap_message();
    expect_fault_latency(65535, "counts saturated");

    // a message held by the core is sampled in its first cycle
    oldest_valid = 1;
    oldest_tag   = 4'd14;
    idle_cycles(5);
    oldest_valid = 0;
    result_valid = 1;
    result_exc   = 1;
    idle_cycles(7);
    result_fire = 1;
    next_cycle();
    quiet_inputs();
    expect_fault_latency(5, "message held by the core");

    // an entry that retires without a trap leaves nothing behind
    oldest_valid = 1;
    oldest_tag   = 4'd15;
    detect(4'd15, FSRC_SLVERR, 0);
    idle_cycles(40);
    oldest_tag = 4'd0;
    idle_cycles(2);
    trap_message();
    expect_fault_latency(2, "detection of a trimmed load");

    // the count saturates
    fault_after(70000);
    expect_fault_latency(65535, "saturated");
    read_all();
    end_test();
  endtask

  task automatic test_perf();
    logic [31:0] first;
    logic [31:0] second;
    logic [31:0] high;
    int start;
    begin_test("performance_counters", 8);

    // cycle counter: reads differ by the cycles between their completions
    read_reg(REG_CYCLE_LO, first);
    start = completion_cycle;
    idle_cycles(17);
    read_reg(REG_CYCLE_LO, second);
    if (second - first != completion_cycle - start)
      fail($sformatf("CYCLE_LO advanced %0d in %0d cycles", second - first, completion_cycle - start
           ));
    for (int gap = 0; gap < 6; gap++) begin
      read_reg(REG_CYCLE_LO, first);
      start = completion_cycle;
      idle_cycles(gap);
      read_reg(REG_CYCLE_LO, second);
      if (second - first != completion_cycle - start)
        fail($sformatf(
             "CYCLE_LO advanced %0d between reads %0d cycles apart",
             second - first,
             completion_cycle - start
             ));
    end
    read_reg(REG_CYCLE_LO, first);
    start = completion_cycle;
    idle_cycles(2);
    read_reg(REG_FMA_LO, second);
    idle_cycles(15);
    read_reg(REG_CYCLE_LO, second);
    if (second - first != completion_cycle - start)
      fail($sformatf(
           "CYCLE_LO advanced %0d in %0d cycles with an FMA_BUSY_LO read between",
           second - first,
           completion_cycle - start
           ));

    // busy cycles and retired instructions
    read_reg(REG_FMA_LO, first);
    fma_busy = 1;
    idle_cycles(37);
    fma_busy = 0;
    idle_cycles(1);
    read_reg(REG_FMA_LO, second);
    if (second - first != 37)
      fail($sformatf("FMA_BUSY_LO advanced %0d for 37 busy cycles", second - first));
    read_reg(REG_RETIRED_LO, first);
    repeat (9) pulse("retire");
    result_fire = 1;
    idle_cycles(6);
    result_fire = 0;
    idle_cycles(1);
    read_reg(REG_RETIRED_LO, second);
    if (second - first != 15)
      fail($sformatf("RETIRED_LO advanced %0d for 15 results", second - first));

    // stopped by PERF_EN
    write_reg(REG_CTRL, 32'h0);
    read_reg(REG_CYCLE_LO, first);
    fma_busy = 1;
    result_fire = 1;
    idle_cycles(10);
    quiet_inputs();
    read_reg(REG_CYCLE_LO, second);
    if (second != first) fail("CYCLE_LO counts with PERF_EN clear");
    read_all();
    write_reg(REG_CTRL, 32'h2);

    // a write to CYCLE_LO clears all three
    fma_busy = 1;
    idle_cycles(5);
    fma_busy = 0;
    write_reg(REG_CYCLE_LO, 32'hFFFF_FFFF);
    read_reg(REG_FMA_LO, first);
    if (first != 0) fail($sformatf("FMA_BUSY_LO %0d after the write to CYCLE_LO", first));
    read_reg(REG_RETIRED_LO, first);
    if (first != 0) fail($sformatf("RETIRED_LO %0d after the write to CYCLE_LO", first));
    read_reg(REG_CYCLE_LO, first);
    if (first > 8) fail($sformatf("CYCLE_LO %0d four cycles after its clear", first));

    // high halves hold the value captured by the last CYCLE_LO read
    read_reg(REG_CYCLE_HI, high);
    if (high != 0) fail($sformatf("CYCLE_HI %08h before 2^32 cycles", high));
    read_all();
    end_test();
  endtask

  // counters placed just below their segment boundaries, so every carry between segments and
  // the error counters' saturation happen within a few cycles
  task automatic test_carry();
    logic [ERRCNT_COUNT-1:0][31:0] counts;
    begin_test("counter_carry", 12);
    counts = u_dut.errcnt_r;
    counts[CNT_ECC_CORRECTED] = 32'h0000_FFFA;
    counts[CNT_ECC_UNCORRECTED] = 32'hFFFF_FFF9;
    counts[CNT_SLVERR] = 32'h00FF_FFFF;
    force u_dut.cycle_r = 64'h0000_FFFF_FFFF_FFF8;
    force u_dut.fma_r = 64'h00FF_FFFF_FFFF_FFFC;
    force u_dut.retired_r = 64'h7FFF_FFFF_FFFF_FFFE;
    force u_dut.errcnt_r = counts;
    model.cycles = 64'h0000_FFFF_FFFF_FFF8;
    model.fma = 64'h00FF_FFFF_FFFF_FFFC;
    model.retired_low = 64'h7FFF_FFFF_FFFF_FFFE;
    model.retired_high = 64'h7FFF_FFFF_FFFF_FFFE;
    model.errcnt[CNT_ECC_CORRECTED] = counts[CNT_ECC_CORRECTED];
    model.errcnt[CNT_ECC_UNCORRECTED] = counts[CNT_ECC_UNCORRECTED];
    model.errcnt[CNT_SLVERR] = counts[CNT_SLVERR];
    fma_busy = 1;
    result_fire = 1;
    ecc_corrected = '1;
    ecc_uncorrected = '1;
    mem_event.slverr = 2'b11;
    #2;
    release u_dut.cycle_r;
    release u_dut.fma_r;
    release u_dut.retired_r;
    release u_dut.errcnt_r;
    next_cycle();
    ecc_corrected = '0;
    ecc_uncorrected = '0;
    mem_event.slverr = '0;
    idle_cycles(9);
    quiet_inputs();
    idle_cycles(2);
    expect_reg(errcnt_addr(CNT_ECC_CORRECTED), 32'h0001_0002, "ERRCNT[4] across its low segment");
    expect_reg(errcnt_addr(CNT_ECC_UNCORRECTED), 32'hFFFF_FFFF, "ERRCNT[5] saturated");
    expect_reg(errcnt_addr(CNT_SLVERR), 32'h0100_0001, "ERRCNT[6] across its low segment");
    read_all();
    expect_reg(REG_CYCLE_HI, 32'h0001_0000, "CYCLE_HI after the carry into bit 48");
    expect_reg(REG_FMA_HI, 32'h0100_0000, "FMA_BUSY_HI after the carry into bit 56");
    expect_reg(REG_RETIRED_HI, 32'h8000_0000, "RETIRED_HI after the carry into bit 63");
    end_test();
  endtask

  task automatic test_back_to_back();
    logic [31:0] data;
    begin_test("back_to_back", 9);
    for (int i = 0; i < 200; i++) begin
      logic [APB_ADDR_W-1:0] addr;
      case (random_below(
          6
      ))
        0: addr = REG_WDOG_BUDGET;
        1: addr = REG_AXI_TIMEOUT;
        2: addr = REG_CTRL;
        3: addr = REG_IRQ_ENABLE;
        4: addr = 12'h01C;
        default: addr = errcnt_addr(random_below(ERRCNT_COUNT));
      endcase
      if (chance(50)) write_reg(addr, random_word(), 4'(random_below(16)));
      else read_reg(addr, data);
    end
    // write then read the same register with no idle cycle
    write_reg(REG_WDOG_BUDGET, 32'h0BAD_F00D);
    read_reg(REG_WDOG_BUDGET, data);
    if (data != 32'h0BAD_F00D) fail($sformatf("back-to-back read after write %08h", data));
    end_test();
  endtask

  // random accesses, events and resets
  task automatic random_event();
    case (random_below(
        14
    ))
      0: begin
        result_valid = 1;
        result_fire = 1;
        result_exc = chance(50);
        result_cause = CAUSE_ILLEGAL;
        result_vstart = VL_W'(random_below(512));
        result_tval = {random_word(), random_word()};
        result_src = result_exc ? FSRC_ILLEGAL : FSRC_NONE;

        // a memory fault reaches the result channel after its report
        if (fault_reported && result_exc) begin
          result_cause   = fault_cause;
          result_src     = fault_src;
          result_vstart  = fault_elem;
          result_tval    = fault_addr;
          result_written = fault_written;
          fault_reported = 0;
        end
      end
      1: begin
        mem_event.fault = 1;
        mem_event.src   = fault_src_e'(random_range_src());
        fault_reported = 1;
        fault_cause = mem_event.src == FSRC_MISALIGN ? CAUSE_LOAD_MISALIGN : CAUSE_LOAD_ACCESS;
        fault_src = mem_event.src;
        fault_elem = VL_W'(random_below(512));
        fault_addr = {random_word(), random_word()};
        fault_written = may_write(mem_event.src) ? (VL_W + 1)'(random_below(VLMAX_MAX + 1)) : '0;
      end
      2: ecc_corrected = TCM_BANKS'(random_below(256));
      3: ecc_uncorrected = TCM_BANKS'(random_below(256));
      4: mem_event.slverr = 1;
      5: mem_event.decerr = 1;
      6: mem_event.axi_timeout = 1;
      7: mem_event.watchdog = 1;
      8: sub_error = 1;
      9: begin
        mem_event.gather_done  = chance(50);
        mem_event.scatter_done = !mem_event.gather_done;
        mem_event.idx_latency  = 16'(random_below(65536));
      end
      10: begin
        sub_wait_valid = 1;
        sub_wait = 16'(random_below(65536));
      end
      11: begin
        result_valid = 1;
        result_exc   = chance(30);
      end
      12: begin
        result_valid = 1;
        result_fire  = 1;
      end
      default: fma_busy = 1;
    endcase
  endtask

  function automatic bit is_read_write(logic [APB_ADDR_W-1:0] addr);
    logic [APB_ADDR_W-1:0] word;
    word = {addr[APB_ADDR_W-1:2], 2'b00};
    return word == REG_CTRL || word == REG_IRQ_ENABLE || word == REG_WDOG_BUDGET ||
        word == REG_AXI_TIMEOUT;
  endfunction

  function automatic int random_range_src();
    return int'(FSRC_MISALIGN) + random_below(int'(FSRC_QUARANTINE) - int'(FSRC_MISALIGN) + 1);
  endfunction

  // only an abort or a posted write error leaves later elements possibly written
  function automatic bit may_write(fault_src_e source);
    return source inside {FSRC_SLVERR, FSRC_DECERR, FSRC_TIMEOUT, FSRC_WATCHDOG, FSRC_QUARANTINE};
  endfunction

  task automatic test_random(int seed);
    int accesses;
    begin_test("random", seed);
    reads_checked = 0;
    accesses = 0;
    fault_reported = 0;
    window_random = 1;
    repeat (3000) begin
      logic [APB_ADDR_W-1:0] addr;
      logic [31:0] data;
      bit write;
      int gap;

      // events only while no write is in its access phase
      gap = random_below(4);
      repeat (gap) begin
        quiet_inputs();
        if (chance(60)) random_event();
        if (chance(5)) quarantine = !quarantine;
        if (chance(5)) idle = !idle;
        if (chance(5)) store_drained = !store_drained;
        next_cycle();
      end
      quiet_inputs();
      if (chance(1)) begin
        rst_n = 0;
        if (chance(50)) fma_busy = 1;
        if (chance(50)) sub_error = 1;
        psel = 1;
        penable = chance(50);
        pwrite = 1;
        paddr = REG_WDOG_BUDGET;
        idle_cycles(1 + random_below(3));
        quiet_inputs();
        apb_idle();
        rst_n = 1;
        fault_reported = 0;
      end
      case (random_below(
          10
      ))
        0, 1: addr = REG_CYCLE_LO + APB_ADDR_W'(4 * random_below(6));
        2: addr = errcnt_addr(random_below(ERRCNT_COUNT));
        3: addr = REG_WCL_BASE + APB_ADDR_W'(4 * random_below(4));
        4: addr = APB_ADDR_W'(random_below(4096));
        default: addr = APB_ADDR_W'(4 * random_below('h0E0 / 4));
      endcase
      write = chance(30);
      if (write && {addr[APB_ADDR_W-1:2], 2'b00} == REG_CTRL) data = random_word() | 32'h2;
      else data = random_word();

      // setup phase may carry events, the access phase of a write may not
      if (chance(50)) random_event();
      psel = 1;
      penable = 0;
      pwrite = write;
      paddr = addr;
      pwdata = data;
      pstrb = write ? (is_read_write(addr) ? 4'(random_below(16)) : 4'hF) : 4'h0;
      next_cycle();
      quiet_inputs();
      if (!write && chance(50)) random_event();
      penable = 1;
      complete_access();
      quiet_inputs();
      apb_idle();
      accesses++;
    end
    $display("  %0d accesses, %0d reads checked", accesses, reads_checked);
    window_random = 0;
    end_test();
  endtask

  task automatic test_reset();
    logic [31:0] data;
    begin_test("reset_first_cycle", 10);
    write_reg(REG_WDOG_BUDGET, 32'h55);
    pulse("sub_error");
    write_reg(REG_CTRL, 32'h3);

    // a write in its access phase when reset is applied, events during reset
    psel = 1;
    penable = 0;
    pwrite = 1;
    paddr = REG_AXI_TIMEOUT;
    pwdata = 32'h77;
    pstrb = 4'hF;
    next_cycle();
    penable = 1;
    rst_n = 0;
    sub_error = 1;
    mem_event.watchdog = 1;
    result_fire = 1;
    result_exc = 1;
    result_cause = CAUSE_ILLEGAL;
    fma_busy = 1;
    idle_cycles(2);
    paddr  = REG_CTRL;
    pwdata = 32'h1;
    idle_cycles(2);
    quiet_inputs();
    psel = 1;
    penable = 0;
    pwrite = 0;
    paddr = REG_AXI_TIMEOUT;
    rst_n = 1;

    // setup phase in the first cycle after reset
    next_cycle();
    penable = 1;
    #1;
    if (pready) fail("PREADY high in the first access-phase cycle after reset");
    complete_access();
    apb_idle();
    expect_reg(REG_WDOG_BUDGET, WDOG_BUDGET_RESET, "WDOG_BUDGET after reset");
    expect_reg(REG_CTRL, 32'h2, "CTRL after a write during reset");
    expect_reg(errcnt_addr(CNT_SUB_ERROR), 0, "ERRCNT[10] after events during reset");
    expect_reg(errcnt_addr(CNT_WATCHDOG), 0, "ERRCNT[9] after events during reset");
    expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS after events during reset");
    expect_reg(REG_FLOG_INFO, 0, "FLOG_INFO after a fault during reset");
    expect_reg(REG_FMA_LO, 0, "FMA_BUSY_LO after busy cycles during reset");

    // a write in the first cycle after reset
    rst_n = 0;
    idle_cycles(2);
    psel = 1;
    penable = 0;
    pwrite = 1;
    paddr = REG_WDOG_BUDGET;
    pwdata = 32'h0000_0321;
    pstrb = 4'hF;
    rst_n = 1;
    next_cycle();
    penable = 1;
    complete_access();
    apb_idle();
    expect_reg(REG_WDOG_BUDGET, 32'h321, "WDOG_BUDGET written in the first cycle after reset");
    read_reg(REG_ID, data);
    end_test();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", only_test)) only_test = "";
    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("inject=%d", inject)) inject = 0;
    cycle = 0;
    tests_passed = 0;
    tests_failed = 0;
    reads_checked = 0;
    rst_n = 0;
    quiet_inputs();
    apb_idle();
    quarantine = 0;
    idle = 1;
    store_drained = 1;
    model_reset();
    previous_model = model;
    setup_model = model;

    if (wanted("reset_values")) test_reset_values();
    if (wanted("access_types")) test_access_types();
    if (wanted("unmapped")) test_unmapped();
    if (wanted("error_events")) test_events();
    if (wanted("interrupts")) test_irq();
    if (wanted("fault_log")) test_fault_log();
    if (wanted("worst_case_latency")) test_wcl();
    if (wanted("fault_latency")) test_fault_latency();
    if (wanted("performance_counters")) test_perf();
    if (wanted("counter_carry")) test_carry();
    if (wanted("back_to_back")) test_back_to_back();
    if (wanted("reset_first_cycle")) test_reset();
    if (wanted("random")) for (int seed = 1; seed <= 3; seed++) test_random(seed);

    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_passed + tests_failed == 0) $fatal(1, "no test named %0s", only_test);
    if (tests_failed != 0) $fatal(1, "%0d tests failed", tests_failed);
    $finish;
  end

endmodule
