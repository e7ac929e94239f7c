module aly_csr
  import aly_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // apb4
    input  logic                    i_apb_psel,
    input  logic                    i_apb_penable,
    input  logic                    i_apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [  APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_apb_pstrb,
    output logic                    o_apb_pready,
    output logic [  APB_DATA_W-1:0] o_apb_prdata,
    output logic                    o_apb_pslverr,

    // events
    input mem_event_t                 i_mem_event,
    input logic       [TCM_BANKS-1:0] i_ecc_corrected,
    input logic       [TCM_BANKS-1:0] i_ecc_uncorrected,
    input logic                       i_sub_error,
    input logic                       i_sub_wait_valid,
    input logic       [         15:0] i_sub_wait,
    input logic                       i_result_fire,
    input logic                       i_result_exc,
    input logic       [          3:0] i_result_cause,
    input logic       [     VL_W-1:0] i_result_vstart,
    input logic       [         63:0] i_result_tval,
    input fault_src_e                 i_result_src,
    input logic       [       VL_W:0] i_result_written,
    input logic                       i_result_valid,
    input logic                       i_oldest_valid,
    input logic       [    TAG_W-1:0] i_oldest_tag,
    input logic                       i_found,
    input logic       [    TAG_W-1:0] i_found_tag,
    input fault_src_e                 i_found_src,
    input logic                       i_found_store,
    input logic                       i_fma_busy,

    // status
    input logic i_quarantine,
    input logic i_idle,
    input logic i_store_drained,

    output mem_ctrl_t o_ctrl,
    output logic      o_irq
);

  localparam int unsigned NUM_ERRCNT = 11;
  localparam int unsigned NUM_WCL = 4;
  localparam int unsigned IRQ_W = 6;

  localparam int unsigned ERR_ILLEGAL = 0;
  localparam int unsigned ERR_MISALIGN = 1;
  localparam int unsigned ERR_PMP = 2;
  localparam int unsigned ERR_RANGE = 3;
  localparam int unsigned ERR_ECC_CORR = 4;
  localparam int unsigned ERR_ECC_UNCORR = 5;
  localparam int unsigned ERR_SLVERR = 6;
  localparam int unsigned ERR_DECERR = 7;
  localparam int unsigned ERR_TIMEOUT = 8;
  localparam int unsigned ERR_WATCHDOG = 9;
  localparam int unsigned ERR_SUB = 10;

  localparam int unsigned IRQ_WATCHDOG = 0;
  localparam int unsigned IRQ_AXI_TIMEOUT = 1;
  localparam int unsigned IRQ_ECC_UNCORR = 2;
  localparam int unsigned IRQ_ECC_CORR = 3;
  localparam int unsigned IRQ_AXI_ERROR = 4;
  localparam int unsigned IRQ_SUB_ERROR = 5;

  localparam int unsigned WCL_GATHER = 0;
  localparam int unsigned WCL_SCATTER = 1;
  localparam int unsigned WCL_SUB = 2;
  localparam int unsigned WCL_FAULT = 3;

  localparam logic [APB_ADDR_W-1:0] REG_CYCLE_LO = REG_PERF_BASE + 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CYCLE_HI = REG_PERF_BASE + 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_FMA_LO = REG_PERF_BASE + 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_FMA_HI = REG_PERF_BASE + 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_RET_LO = REG_PERF_BASE + 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_RET_HI = REG_PERF_BASE + 12'h014;

  // apb request register
  // every transfer takes one wait state, so the address is decoded from flops and PRDATA and
  // PSLVERR leave from flops
  logic                    apb_sel_r;
  logic                    apb_enable_r;
  logic                    apb_write_r;
  logic [  APB_ADDR_W-1:0] apb_addr_r;
  logic [  APB_DATA_W-1:0] apb_wdata_r;
  logic [APB_DATA_W/8-1:0] apb_strb_r;
  logic                    ready_r;
  logic [  APB_DATA_W-1:0] prdata_r;
  logic                    pslverr_r;
  logic                    first_access;
  logic                    wr_access;
  logic                    rd_sample;
  logic [  APB_ADDR_W-1:0] addr;
  logic [            31:0] wmask;
  logic                    mapped;
  logic [            31:0] rdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apb_sel_r <= 1'b0;
      apb_enable_r <= 1'b0;
    end else begin
      apb_sel_r <= i_apb_psel;
      apb_enable_r <= i_apb_penable;
    end
  end

  always_ff @(posedge i_clk) begin
    apb_write_r <= i_apb_pwrite;
    apb_addr_r  <= {i_apb_paddr[APB_ADDR_W-1:2], 2'b00};
    apb_wdata_r <= i_apb_pwdata;
    apb_strb_r  <= i_apb_pstrb;
  end

  // the cycle after the setup phase is the first access cycle, the one after it the last
  assign first_access = apb_sel_r && !apb_enable_r;
  assign wr_access = ready_r && apb_write_r;
  assign rd_sample = first_access && !apb_write_r;
  assign addr = apb_addr_r;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      wmask[8*b+:8] = {8{apb_strb_r[b]}};
    end
  end

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [31:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // event register
  // every event reaches the counters, the log and the interrupts one cycle later, all alike,
  // so their order is kept
  mem_event_t                 event_r;
  logic       [TCM_BANKS-1:0] ecc_corrected_r;
  logic       [TCM_BANKS-1:0] ecc_uncorrected_r;
  logic                       sub_error_r;
  logic                       sub_wait_valid_r;
  logic       [         15:0] sub_wait_r;
  logic                       result_fire_r;
  logic                       result_exc_r;
  logic       [          3:0] result_cause_r;
  logic       [     VL_W-1:0] result_vstart_r;
  logic       [         63:0] result_tval_r;
  fault_src_e                 result_src_r;
  logic       [       VL_W:0] result_written_r;
  logic                       fma_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_r <= '0;
      ecc_corrected_r <= '0;
      ecc_uncorrected_r <= '0;
      sub_error_r <= 1'b0;
      sub_wait_valid_r <= 1'b0;
      result_fire_r <= 1'b0;
      fma_busy_r <= 1'b0;
    end else begin
      event_r <= i_mem_event;
      ecc_corrected_r <= i_ecc_corrected;
      ecc_uncorrected_r <= i_ecc_uncorrected;
      sub_error_r <= i_sub_error;
      sub_wait_valid_r <= i_sub_wait_valid;
      result_fire_r <= i_result_fire;
      fma_busy_r <= i_fma_busy;
    end
  end

  always_ff @(posedge i_clk) begin
    sub_wait_r <= i_sub_wait;
    result_exc_r <= i_result_exc;
    result_cause_r <= i_result_cause;
    result_vstart_r <= i_result_vstart;
    result_tval_r <= i_result_tval;
    result_src_r <= i_result_src;
    result_written_r <= i_result_written;
  end

  // fault report latency
  // The window's oldest entry and the result handshake are registered here, which puts them in
  // step with the memory pipeline's detection, already one cycle late from its register. The
  // count runs from the later of the entry becoming oldest and the detection. A fault that is
  // never flagged while its entry is oldest was known before, so it counts from becoming oldest.
  logic             oldest_valid_r;
  logic [TAG_W-1:0] oldest_tag_r;
  logic             result_wait_r;
  logic             exc_shown_r;
  logic             exc_first_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oldest_valid_r <= 1'b0;
      result_wait_r <= 1'b0;
      exc_shown_r <= 1'b0;
      exc_first_r <= 1'b0;
    end else begin
      oldest_valid_r <= i_oldest_valid;
      result_wait_r <= i_result_valid && !i_result_fire;
      exc_shown_r <= i_result_valid && i_result_exc && !i_result_fire;
      exc_first_r <= i_result_valid && i_result_exc && !exc_shown_r;
    end
  end

  always_ff @(posedge i_clk) begin
    oldest_tag_r <= i_oldest_tag;
  end

  // port event to detection flag, per source
  function automatic logic [15:0] found_lag(fault_src_e src, logic store);
    logic [15:0] lag;
    lag = 16'd3;
    if (src == FSRC_ECC && store) lag = 16'd4;
    if (src == FSRC_QUARANTINE && store) lag = 16'd2;
    // the manager declares a timeout in the cycle after the read's count reaches AXI_TIMEOUT
    if (src == FSRC_TIMEOUT) lag = 16'd4;
    return lag;
  endfunction

  logic             track_valid_r;
  logic [TAG_W-1:0] track_tag_r;
  logic             found_r;
  logic [     15:0] since_oldest_r;
  logic [     15:0] since_found_r;
  logic             fresh;
  logic             found_now;
  logic [     15:0] found_start;
  logic             fault_lat_valid_r;
  logic [     15:0] fault_lat_r;

  assign fresh = oldest_valid_r && (!track_valid_r || oldest_tag_r != track_tag_r);
  assign found_now = oldest_valid_r && i_found && i_found_tag == oldest_tag_r;
  assign found_start = found_lag(i_found_src, i_found_store) + 16'd1;

  // Cycles in which a result waits for the core do not count as oldest. Detection is a moment
  // in time, so the cycles since it always count.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || exc_first_r) begin
      track_valid_r  <= 1'b0;
      track_tag_r    <= '0;
      found_r        <= 1'b0;
      since_oldest_r <= '0;
      since_found_r  <= '0;
    end else if (fresh) begin
      track_valid_r  <= 1'b1;
      track_tag_r    <= oldest_tag_r;
      found_r        <= found_now;
      since_oldest_r <= result_wait_r ? 16'd0 : 16'd1;
      since_found_r  <= found_start;
    end else begin
      if (oldest_valid_r && !result_wait_r && since_oldest_r != '1) begin
        since_oldest_r <= since_oldest_r + 16'd1;
      end
      if (found_r) begin
        if (since_found_r != '1) since_found_r <= since_found_r + 16'd1;
      end else if (found_now) begin
        found_r       <= 1'b1;
        since_found_r <= found_start;
      end
    end
  end

  // the sample is registered ahead of the maximum
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_lat_valid_r <= 1'b0;
    end else begin
      fault_lat_valid_r <= exc_first_r;
    end
  end

  always_ff @(posedge i_clk) begin
    fault_lat_r <= found_r && since_found_r < since_oldest_r ? since_found_r : since_oldest_r;
  end

  // control registers
  logic             posted_r;
  logic             perf_en_r;
  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_enable_r;
  logic [     31:0] wdog_budget_r;
  logic [     31:0] axi_timeout_r;
  logic [     31:0] ctrl_new;
  logic [     31:0] irq_enable_new;

  assign ctrl_new = merge({30'd0, perf_en_r, posted_r}, apb_wdata_r, wmask);
  assign irq_enable_new = merge({{(32 - IRQ_W) {1'b0}}, irq_enable_r}, apb_wdata_r, wmask);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      posted_r <= 1'b0;
      perf_en_r <= 1'b1;
      irq_enable_r <= 6'b000111;
      wdog_budget_r <= WDOG_BUDGET_RESET;
      axi_timeout_r <= AXI_TIMEOUT_RESET;
    end else if (wr_access) begin
      case (addr)
        REG_CTRL: begin
          posted_r  <= ctrl_new[0];
          perf_en_r <= ctrl_new[1];
        end
        REG_IRQ_ENABLE: irq_enable_r <= irq_enable_new[IRQ_W-1:0];
        REG_WDOG_BUDGET: wdog_budget_r <= merge(wdog_budget_r, apb_wdata_r, wmask);
        REG_AXI_TIMEOUT: axi_timeout_r <= merge(axi_timeout_r, apb_wdata_r, wmask);
        default: ;
      endcase
    end
  end

  // interrupt status
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_WATCHDOG] = event_r.watchdog;
    irq_set[IRQ_AXI_TIMEOUT] = event_r.axi_timeout;
    irq_set[IRQ_ECC_UNCORR] = |ecc_uncorrected_r;
    irq_set[IRQ_ECC_CORR] = |ecc_corrected_r;
    irq_set[IRQ_AXI_ERROR] = |{event_r.slverr, event_r.decerr};
    irq_set[IRQ_SUB_ERROR] = sub_error_r;
    irq_clear = '0;
    if (wr_access && addr == REG_IRQ_STATUS) begin
      irq_clear = apb_wdata_r[IRQ_W-1:0] & wmask[IRQ_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
    end
  end

  // fault log
  logic            flog_valid_r;
  logic [     3:0] flog_cause_r;
  logic [     3:0] flog_src_r;
  logic [VL_W-1:0] flog_elem_r;
  logic [    63:0] flog_addr_r;
  logic [  VL_W:0] flog_written_r;
  logic            flog_clear;

  assign flog_clear = wr_access && addr == REG_FLOG_INFO && apb_wdata_r[0] && apb_strb_r[0];

  // Every field is taken from the result message of the trap. Memory faults reach the register
  // block earlier as events, but a younger instruction's fault can arrive between the trap's
  // event and its result, so the events only feed the counters.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flog_clear) begin
      flog_valid_r <= 1'b0;
      flog_cause_r <= '0;
      flog_src_r <= '0;
      flog_elem_r <= '0;
      flog_addr_r <= '0;
      flog_written_r <= '0;
    end else if (result_fire_r && result_exc_r && !flog_valid_r) begin
      flog_valid_r <= 1'b1;
      flog_cause_r <= result_cause_r;
      flog_src_r <= result_src_r;
      flog_elem_r <= result_vstart_r;
      flog_addr_r <= result_tval_r;
      flog_written_r <= result_written_r;
    end
  end

  // counters are built from 16-bit segments with carry select, so no carry chain is longer than
  // one segment
  localparam int unsigned SEG_W = 16;
  localparam int unsigned INC_W = $clog2(TCM_BANKS + 1);

  function automatic logic [63:0] increment(logic [63:0] value, logic step);
    logic [63:0] result;
    logic carry;
    carry = step;
    for (int unsigned s = 0; s < 64 / SEG_W; s++) begin
      result[s*SEG_W+:SEG_W] = carry ? value[s*SEG_W+:SEG_W] + SEG_W'(1) : value[s*SEG_W+:SEG_W];
      carry = carry && &value[s*SEG_W+:SEG_W];
    end
    return result;
  endfunction

  function automatic logic [31:0] add_saturate(logic [31:0] value, logic [INC_W-1:0] step);
    logic [SEG_W:0] low;
    logic [31:0] result;
    logic carry;
    low = {1'b0, value[SEG_W-1:0]} + (SEG_W + 1)'(step);
    result[SEG_W-1:0] = low[SEG_W-1:0];
    carry = low[SEG_W];
    for (int unsigned s = 1; s < 32 / SEG_W; s++) begin
      result[s*SEG_W+:SEG_W] = carry ? value[s*SEG_W+:SEG_W] + SEG_W'(1) : value[s*SEG_W+:SEG_W];
      carry = carry && &value[s*SEG_W+:SEG_W];
    end
    return carry ? '1 : result;
  endfunction

  // error counters; several banks can report in one cycle
  logic [NUM_ERRCNT-1:0][INC_W-1:0] err_inc;
  logic [NUM_ERRCNT-1:0][INC_W-1:0] err_inc_r;
  logic [NUM_ERRCNT-1:0][     31:0] errcnt_r;
  logic                             mem_fault;

  // the increments are found from the inputs and registered beside the events, so they reach
  // the counters in the same cycle as the events reach the log and the interrupts
  assign mem_fault = i_mem_event.fault;

  always_comb begin
    err_inc = '0;
    err_inc[ERR_ILLEGAL] = INC_W'(i_result_fire && i_result_exc && i_result_cause == CAUSE_ILLEGAL);
    err_inc[ERR_MISALIGN] = INC_W'(mem_fault && i_mem_event.src == FSRC_MISALIGN);
    err_inc[ERR_PMP] = INC_W'(mem_fault && i_mem_event.src == FSRC_PMP);
    err_inc[ERR_RANGE] = INC_W'(mem_fault && i_mem_event.src == FSRC_RANGE);
    err_inc[ERR_ECC_CORR] = INC_W'($countones(i_ecc_corrected));
    err_inc[ERR_ECC_UNCORR] = INC_W'($countones(i_ecc_uncorrected));
    err_inc[ERR_SLVERR] = INC_W'(i_mem_event.slverr[0]) + INC_W'(i_mem_event.slverr[1]);
    err_inc[ERR_DECERR] = INC_W'(i_mem_event.decerr[0]) + INC_W'(i_mem_event.decerr[1]);
    err_inc[ERR_TIMEOUT] = INC_W'(i_mem_event.axi_timeout);
    err_inc[ERR_WATCHDOG] = INC_W'(i_mem_event.watchdog);
    err_inc[ERR_SUB] = INC_W'(i_sub_error);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_inc_r <= '0;
    end else begin
      err_inc_r <= err_inc;
    end
  end

  for (genvar k = 0; k < NUM_ERRCNT; k++) begin : g_errcnt
    logic clear;

    assign clear = wr_access && addr == REG_ERRCNT_BASE + APB_ADDR_W'(4 * k);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || clear) begin
        errcnt_r[k] <= '0;
      end else if (err_inc_r[k] != '0) begin
        errcnt_r[k] <= add_saturate(errcnt_r[k], err_inc_r[k]);
      end
    end
  end

  logic [15:0][31:0] errcnt_view;

  assign errcnt_view = {{(16 - NUM_ERRCNT) {32'd0}}, errcnt_r};

  // worst-case latency counters
  logic [NUM_WCL-1:0]       wcl_valid;
  logic [NUM_WCL-1:0][15:0] wcl_sample;
  logic [NUM_WCL-1:0][15:0] wcl_r;

  always_comb begin
    wcl_valid[WCL_GATHER] = event_r.gather_done;
    wcl_sample[WCL_GATHER] = event_r.idx_latency;
    wcl_valid[WCL_SCATTER] = event_r.scatter_done;
    wcl_sample[WCL_SCATTER] = event_r.idx_latency;
    wcl_valid[WCL_SUB] = sub_wait_valid_r;
    wcl_sample[WCL_SUB] = sub_wait_r;
    wcl_valid[WCL_FAULT] = fault_lat_valid_r;
    wcl_sample[WCL_FAULT] = fault_lat_r;
  end

  for (genvar k = 0; k < NUM_WCL; k++) begin : g_wcl
    logic clear;

    assign clear = wr_access && addr == REG_WCL_BASE + APB_ADDR_W'(4 * k);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || clear) begin
        wcl_r[k] <= '0;
      end else if (wcl_valid[k] && wcl_sample[k] > wcl_r[k]) begin
        wcl_r[k] <= wcl_sample[k];
      end
    end
  end

  // performance counters; reading a low half captures every high half
  logic [63:0] cycle_r;
  logic [63:0] fma_r;
  logic [63:0] retired_r;
  logic [31:0] cycle_hi_r;
  logic [31:0] fma_hi_r;
  logic [31:0] retired_hi_r;
  logic        perf_clear_r;
  logic        perf_capture;

  // the clear reaches 192 registers and is decoded a cycle early, in the first access cycle
  // (APB holds the address and direction through the access phase)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      perf_clear_r <= 1'b0;
    end else begin
      perf_clear_r <= first_access && apb_write_r && addr == REG_CYCLE_LO;
    end
  end

  assign perf_capture = rd_sample && (addr == REG_CYCLE_LO || addr == REG_FMA_LO || addr == REG_RET_LO);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || perf_clear_r) begin
      cycle_r <= '0;
      fma_r <= '0;
      retired_r <= '0;
    end else if (perf_en_r) begin
      cycle_r <= increment(cycle_r, 1'b1);
      fma_r <= increment(fma_r, fma_busy_r);
      retired_r <= increment(retired_r, result_fire_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || perf_clear_r) begin
      cycle_hi_r <= '0;
      fma_hi_r <= '0;
      retired_hi_r <= '0;
    end else if (perf_capture) begin
      cycle_hi_r <= cycle_r[63:32];
      fma_hi_r <= fma_r[63:32];
      retired_hi_r <= retired_r[63:32];
    end
  end

  // read mux
  always_comb begin
    rdata  = '0;
    mapped = 1'b1;
    case (addr)
      REG_ID: rdata = ALY_ID_VALUE;
      REG_CTRL: rdata = {30'd0, perf_en_r, posted_r};
      REG_STATUS: rdata = {29'd0, i_store_drained, i_idle, i_quarantine};
      REG_IRQ_STATUS: rdata = 32'(irq_status_r);
      REG_IRQ_ENABLE: rdata = 32'(irq_enable_r);
      REG_WDOG_BUDGET: rdata = wdog_budget_r;
      REG_AXI_TIMEOUT: rdata = axi_timeout_r;
      REG_FLOG_INFO: rdata = {20'd0, flog_src_r, flog_cause_r, 3'd0, flog_valid_r};
      REG_FLOG_ELEM: rdata = 32'(flog_elem_r);
      REG_FLOG_ADDR_LO: rdata = flog_addr_r[31:0];
      REG_FLOG_ADDR_HI: rdata = flog_addr_r[63:32];
      REG_FLOG_WRITTEN: rdata = 32'(flog_written_r);
      REG_CYCLE_LO: rdata = cycle_r[31:0];
      REG_CYCLE_HI: rdata = cycle_hi_r;
      REG_FMA_LO: rdata = fma_r[31:0];
      REG_FMA_HI: rdata = fma_hi_r;
      REG_RET_LO: rdata = retired_r[31:0];
      REG_RET_HI: rdata = retired_hi_r;
      default: begin
        if (addr >= REG_ERRCNT_BASE && addr < REG_ERRCNT_BASE + APB_ADDR_W'(4 * NUM_ERRCNT)) begin
          rdata = errcnt_view[addr[5:2]];
        end else if (addr >= REG_WCL_BASE && addr < REG_WCL_BASE + APB_ADDR_W'(4 * NUM_WCL)) begin
          rdata = 32'(wcl_r[addr[3:2]]);
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // apb response, sampled in the first access cycle, ready held low in reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r   <= 1'b0;
      prdata_r  <= '0;
      pslverr_r <= 1'b0;
    end else begin
      ready_r   <= first_access;
      prdata_r  <= (rd_sample && mapped) ? rdata : '0;
      pslverr_r <= first_access && !mapped;
    end
  end

  assign o_apb_pready = ready_r && i_rst_n;
  assign o_apb_prdata = prdata_r;
  assign o_apb_pslverr = pslverr_r;

  assign o_ctrl.posted_writes = posted_r;
  assign o_ctrl.wdog_budget = wdog_budget_r;
  assign o_ctrl.axi_timeout = axi_timeout_r;
  assign o_irq = |(irq_status_r & irq_enable_r);

  // fields read elsewhere or kept for width
  logic unused;
  assign unused = ^{i_apb_paddr[1:0], event_r, ctrl_new[31:2], irq_enable_new[31:IRQ_W]};

  // assertions
  property p_apb_setup_before_access;
    @(posedge i_clk) disable iff (!i_rst_n) (i_apb_psel && i_apb_penable) |-> $past(
        i_apb_psel
    );
  endproperty
  a_apb_setup_before_access :
  assert property (p_apb_setup_before_access);

  property p_apb_one_wait_state;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_apb_psel && !i_apb_penable) |=> !o_apb_pready ##1 o_apb_pready;
  endproperty
  a_apb_one_wait_state :
  assert property (p_apb_one_wait_state);

  property p_apb_ready_pulse;
    @(posedge i_clk) disable iff (!i_rst_n) o_apb_pready |=> !o_apb_pready;
  endproperty
  a_apb_ready_pulse :
  assert property (p_apb_ready_pulse);

  property p_no_ready_in_reset;
    @(posedge i_clk) !i_rst_n |=> !o_apb_pready || i_rst_n;
  endproperty
  a_no_ready_in_reset :
  assert property (p_no_ready_in_reset);

  property p_perf_clear;
    @(posedge i_clk) disable iff (!i_rst_n) perf_clear_r == (wr_access && addr == REG_CYCLE_LO);
  endproperty
  a_perf_clear :
  assert property (p_perf_clear);

  property p_irq_level;
    @(posedge i_clk) disable iff (!i_rst_n) o_irq |-> |irq_status_r;
  endproperty
  a_irq_level :
  assert property (p_irq_level);

  property p_found_tracked;
    @(posedge i_clk) disable iff (!i_rst_n) found_r |-> track_valid_r;
  endproperty
  a_found_tracked :
  assert property (p_found_tracked);

  property p_fault_sampled;
    @(posedge i_clk) disable iff (!i_rst_n) exc_first_r |=> fault_lat_valid_r;
  endproperty
  a_fault_sampled :
  assert property (p_fault_sampled);

endmodule
