module tb_axi;
  import aly_pkg::*;

  localparam int DATA_BYTES = MAXI_DATA_W / 8;
  localparam int IN_FLIGHT = MAXI_OUTSTANDING;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] PROT_VALUE = 3'b010;
  localparam int MAX_MESSAGES = 10;

  // how an open request may end after a timeout or an abort
  localparam int KEEP = 0;
  localparam int LOOSE = 1;
  localparam int STRICT = 2;

  class read_txn;
    axi_areq_t request;
    int accept_cycle;
    bit quarantined;
    int abandon;
    int abandon_cycle;
    bit issued;
    logic [MAXI_DATA_W-1:0] bus_data[$];
    logic [1:0] bus_resp[$];
    int bus_cycle[$];
    int delivered;
    bit timed_out;
    bit done;
  endclass

  class write_txn;
    axi_areq_t request;
    int accept_cycle;
    bit quarantined;
    int abandon;
    int abandon_cycle;
    bit issued;
    logic [MAXI_DATA_W-1:0] data[$];
    logic [DATA_BYTES-1:0] strb[$];
    int pipe_cycle[$];
    bit keep_data;
    bit bus_b;
    logic [1:0] bus_bresp;
    int bus_b_cycle;
    bit timed_out;
    bit done;
  endclass

  class bus_read;
    axi_areq_t request;
    read_txn txn;
    bit accepted;
    bit withdrawn;
    int valid_cycle;
    int accept_cycle;
    int ready_cycle;
    int beats;
  endclass

  class bus_write;
    axi_areq_t request;
    write_txn txn;
    bit accepted;
    bit withdrawn;
    int valid_cycle;
    int accept_cycle;
    int beats;
    int b_ready_cycle;
    bit b_done;
    int b_beats;
    int own_cycle;
  endclass

  typedef struct {
    axi_wreq_t beat;
    int first_cycle;
    int taken_cycle;
    bit in_quarantine;
  } bus_beat_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic i_ar_valid;
  logic o_ar_ready;
  axi_areq_t i_ar;
  logic o_r_valid;
  logic i_r_ready;
  axi_rrsp_t o_r;
  logic i_aw_valid;
  logic o_aw_ready;
  axi_areq_t i_aw;
  logic i_w_valid;
  logic o_w_ready;
  axi_wreq_t i_w;
  logic o_b_valid;
  logic i_b_ready;
  axi_err_e o_b_err;
  logic o_b_refused;
  logic i_abort;
  logic i_abort_fill;
  mem_ctrl_t i_ctrl;
  logic o_quarantine;
  logic o_idle;
  logic o_evt_timeout;
  logic [1:0] o_evt_slverr;
  logic [1:0] o_evt_decerr;

  logic awvalid;
  logic awready;
  logic [MAXI_ID_W-1:0] awid;
  logic [PA_WIDTH-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic wvalid;
  logic wready;
  logic [MAXI_DATA_W-1:0] wdata;
  logic [DATA_BYTES-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [MAXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [MAXI_ID_W-1:0] arid;
  logic [PA_WIDTH-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic rvalid;
  logic rready;
  logic [MAXI_ID_W-1:0] rid;
  logic [MAXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  // checker self-test: +inject=N corrupts what the testbench sees of the DUT
  int inject;
  axi_rrsp_t dut_o_r;
  logic dut_o_quarantine;
  logic dut_o_idle;
  logic dut_o_evt_timeout;
  logic [DATA_BYTES-1:0] dut_wstrb;
  logic dut_wlast;
  logic dut_rready;
  logic dut_arvalid;
  int inject_cycle;

  always_comb begin
    o_r = dut_o_r;
    o_quarantine = dut_o_quarantine;
    o_idle = dut_o_idle;
    o_evt_timeout = dut_o_evt_timeout;
    wstrb = dut_wstrb;
    wlast = dut_wlast;
    rready = dut_rready;
    arvalid = dut_arvalid;
    case (inject)
      1: if (wstrb == '0) wstrb = '1;
      2: if (o_quarantine) rready = 0;
      3: if (o_r.err == AXR_SLVERR) o_r.err = AXR_OKAY;
      4: if (inject_cycle % 40 == 7) arvalid = 0;
      5: o_evt_timeout = 0;
      6: o_quarantine = 0;
      7: if (inject_cycle % 40 == 7) wlast = !wlast;
      8: o_idle = 1;
      9: if (inject_cycle % 40 == 7) o_r.data[0] = !o_r.data[0];
      default: ;
    endcase
  end

  aly_axi u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_ar_valid    (i_ar_valid),
      .o_ar_ready    (o_ar_ready),
      .i_ar          (i_ar),
      .o_ar_refused  (),
      .o_r_valid     (o_r_valid),
      .i_r_ready     (i_r_ready),
      .o_r           (dut_o_r),
      .i_aw_valid    (i_aw_valid),
      .o_aw_ready    (o_aw_ready),
      .i_aw          (i_aw),
      .o_aw_refused  (),
      .i_w_valid     (i_w_valid),
      .o_w_ready     (o_w_ready),
      .i_w           (i_w),
      .o_b_valid     (o_b_valid),
      .i_b_ready     (i_b_ready),
      .o_b_err       (o_b_err),
      .o_b_refused   (o_b_refused),
      .i_abort       (i_abort),
      .i_abort_fill  (i_abort_fill),
      .i_ctrl        (i_ctrl),
      .o_quarantine  (dut_o_quarantine),
      .o_idle        (dut_o_idle),
      .o_evt_timeout (dut_o_evt_timeout),
      .o_evt_slverr  (o_evt_slverr),
      .o_evt_decerr  (o_evt_decerr),
      .o_maxi_awvalid(awvalid),
      .i_maxi_awready(awready),
      .o_maxi_awid   (awid),
      .o_maxi_awaddr (awaddr),
      .o_maxi_awlen  (awlen),
      .o_maxi_awsize (awsize),
      .o_maxi_awburst(awburst),
      .o_maxi_awlock (awlock),
      .o_maxi_awcache(awcache),
      .o_maxi_awprot (awprot),
      .o_maxi_awqos  (awqos),
      .o_maxi_wvalid (wvalid),
      .i_maxi_wready (wready),
      .o_maxi_wdata  (wdata),
      .o_maxi_wstrb  (dut_wstrb),
      .o_maxi_wlast  (dut_wlast),
      .i_maxi_bvalid (bvalid),
      .o_maxi_bready (bready),
      .i_maxi_bid    (bid),
      .i_maxi_bresp  (bresp),
      .o_maxi_arvalid(dut_arvalid),
      .i_maxi_arready(arready),
      .o_maxi_arid   (arid),
      .o_maxi_araddr (araddr),
      .o_maxi_arlen  (arlen),
      .o_maxi_arsize (arsize),
      .o_maxi_arburst(arburst),
      .o_maxi_arlock (arlock),
      .o_maxi_arcache(arcache),
      .o_maxi_arprot (arprot),
      .o_maxi_arqos  (arqos),
      .i_maxi_rvalid (rvalid),
      .o_maxi_rready (dut_rready),
      .i_maxi_rid    (rid),
      .i_maxi_rdata  (rdata),
      .i_maxi_rresp  (rresp),
      .i_maxi_rlast  (rlast)
  );

  always #5 clk = ~clk;

  // test bookkeeping
  int cycle;
  string test_name;
  int test_seed;
  int test_errors;
  int tests_passed;
  int tests_failed;
  string only_test;
  bit verbose;
  int reset_seeds;

  // stimulus controls
  bit reset_active;
  bit abort_request;
  bit abort_fill = 1;
  mem_ctrl_t ctrl;
  int timeout_cycles;

  // subordinate model controls
  int ar_ready_pct;
  int aw_ready_pct;
  int w_ready_pct;
  int r_gap_pct;
  int r_latency_min;
  int r_latency_max;
  int b_latency_min;
  int b_latency_max;
  bit ar_stuck;
  bit aw_stuck;
  bit w_stuck;
  bit r_hang;
  bit b_hang;
  int w_stuck_after;
  int r_hang_after;
  int b_hang_after;
  int w_ready_every;
  int w_slow_after_last;
  int early_b_write;
  int early_b_beats;

  // pipe driver controls
  int pipe_ar_pct;
  int pipe_aw_pct;
  int pipe_w_pct;
  int pipe_r_ready_pct;
  int pipe_b_ready_pct;
  bit pipe_w_hold;
  bit pipe_serial_writes;

  // pipe side
  axi_areq_t read_queue[$];
  axi_areq_t write_queue[$];
  bit pipe_ar_valid;
  axi_areq_t pipe_ar;
  bit pipe_aw_valid;
  axi_areq_t pipe_aw;
  bit pipe_w_valid;
  axi_wreq_t pipe_w;
  read_txn reads[$];
  write_txn writes[$];
  int read_head;
  int write_head;
  int w_txn_index;

  // bus side
  bus_read bus_reads[$];
  bus_write bus_writes[$];
  bus_beat_t w_beats[$];
  int r_index;
  int w_match_index;
  int b_index;
  bus_read ar_pending;
  bus_write aw_pending;
  bit w_pending;
  axi_wreq_t w_held;
  int w_first_cycle;
  bit w_first_in_quarantine;
  bit model_r_valid;
  logic [MAXI_DATA_W-1:0] model_r_data;
  logic [1:0] model_r_resp;
  logic model_r_last;
  bit model_b_valid;
  logic [1:0] model_b_resp;

  // monitors
  int reads_in_flight;
  int writes_in_flight;
  int max_reads_in_flight;
  int max_writes_in_flight;
  int read_idle_since;
  int write_idle_since;
  int last_b_cycle;
  int answered_beat_cycle;
  int timeout_events;
  int last_timeout_cycle;
  int last_read_gap;
  int last_write_gap;
  bit timeout_prev;
  int quarantine_check_cycle;
  bit quarantine_prev;
  int quarantine_enter_cycle;
  int quiet_quarantine_cycles;
  bit open_prev;
  bit missing_timeout_reported;
  bit quiet_quarantine_reported;
  int slverr_pulses;
  int decerr_pulses;
  int slverr_events;
  int decerr_events;
  int slverr_delivered;
  int decerr_delivered;
  int slverr_cycles;
  int decerr_cycles;
  bit slverr_now;
  bit decerr_now;
  int quarantine_exit_cycle;
  int reset_release_cycle;
  bit valid_prev;
  int resets_with_valid;

  longint unsigned rng_state;

  function automatic void seed_random(int seed);
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (longint'(seed) * 64'hD1B5_4A32_D192_ED03);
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

  function automatic int random_range(int low, int high);
    return low + random_below(high - low + 1);
  endfunction

  function automatic logic [MAXI_DATA_W-1:0] random_data();
    logic [MAXI_DATA_W-1:0] value;
    for (int i = 0; i < MAXI_DATA_W / 16; i++) value[i*16+:16] = 16'(random_below(65536));
    return value;
  endfunction

  function automatic axi_areq_t noise_request();
    axi_areq_t request;
    request.addr = {8'(random_below(256)), 16'(random_below(65536)), 16'(random_below(65536))};
    request.len  = 8'(random_below(256));
    request.size = 3'(random_below(8));
    return request;
  endfunction

  function automatic axi_wreq_t noise_beat();
    axi_wreq_t beat;
    beat.data = random_data();
    beat.strb = DATA_BYTES'(random_below(65536));
    beat.last = 1'(random_below(2));
    return beat;
  endfunction

  function automatic void fail(string message);
    if (test_errors < MAX_MESSAGES)
      $display("  FAIL %0s seed %0d cycle %0d: %0s", test_name, test_seed, cycle, message);
    test_errors++;
  endfunction

  // address map of the subordinate model: bits 19:16 select the response
  function automatic logic [1:0] region_resp(logic [PA_WIDTH-1:0] addr);
    case (addr[19:16])
      4'hE: return RESP_SLVERR;
      4'hD: return RESP_DECERR;
      4'hC: return addr[7:4] == 4'h3 ? RESP_SLVERR : RESP_OKAY;
      default: return RESP_OKAY;
    endcase
  endfunction

  function automatic logic [PA_WIDTH-1:0] beat_address(axi_areq_t request, int beat);
    logic [PA_WIDTH-1:0] aligned;
    aligned = request.addr & ~((PA_WIDTH'(1) << request.size) - 1);
    if (beat == 0) return request.addr;
    return aligned + (PA_WIDTH'(beat) << request.size);
  endfunction

  function automatic logic [1:0] write_resp(axi_areq_t request);
    logic [1:0] resp;
    resp = RESP_OKAY;
    for (int j = 0; j <= int'(request.len); j++) begin
      logic [1:0] beat_resp;
      beat_resp = region_resp(beat_address(request, j));
      if (beat_resp == RESP_DECERR) resp = RESP_DECERR;
      else if (beat_resp == RESP_SLVERR && resp == RESP_OKAY) resp = RESP_SLVERR;
    end
    return resp;
  endfunction

  function automatic axi_err_e map_resp(logic [1:0] resp);
    case (resp)
      RESP_SLVERR: return AXR_SLVERR;
      RESP_DECERR: return AXR_DECERR;
      default: return AXR_OKAY;
    endcase
  endfunction

  function automatic string request_text(axi_areq_t request);
    return $sformatf("addr %010h len %0d size %0d", request.addr, request.len, request.size);
  endfunction

  function automatic axi_areq_t make_request(logic [3:0] region, int len, int size);
    axi_areq_t request;
    int bytes;
    int start;
    bytes = (len + 1) << size;
    start = random_below((4096 - bytes) / (1 << size) + 1) << size;
    request.addr = {20'h00080 + 20'(random_below(16)), region, 4'(random_below(16)), 12'(start)};
    request.len = 8'(len);
    request.size = 3'(size);
    return request;
  endfunction

  function automatic axi_areq_t random_request(int error_pct);
    int pick;
    int len;
    logic [3:0] region;
    pick = random_below(100);
    if (pick >= error_pct) region = 4'h1 + 4'(random_below(8));
    else if (pick < error_pct / 3) region = 4'hE;
    else if (pick < 2 * error_pct / 3) region = 4'hD;
    else region = 4'hC;
    pick = random_below(100);
    if (pick < 50) len = 0;
    else if (pick < 85) len = random_range(1, 7);
    else len = random_range(8, 31);
    return make_request(region, len, random_below(5));
  endfunction

  // state queries
  function automatic bit reads_open();
    return read_head < reads.size();
  endfunction

  function automatic bit writes_open();
    if (write_head < writes.size()) return 1'b1;
    return w_txn_index < writes.size();
  endfunction

  function automatic bit read_bus_open();
    return ar_pending != null || reads_in_flight > 0;
  endfunction

  function automatic bit write_bus_open();
    if (aw_pending != null || w_pending || w_beats.size() > 0) return 1'b1;
    if (w_match_index < bus_writes.size()) return 1'b1;
    return b_index < bus_writes.size();
  endfunction

  function automatic bit bus_open();
    return read_bus_open() || write_bus_open();
  endfunction

  function automatic bit pipe_open();
    return reads_open() || writes_open();
  endfunction

  function automatic bit pipe_busy();
    return pipe_open() || read_queue.size() > 0 || write_queue.size() > 0 || pipe_ar_valid ||
        pipe_aw_valid;
  endfunction

  function automatic void clear_state();
    reads.delete();
    writes.delete();
    bus_reads.delete();
    bus_writes.delete();
    w_beats.delete();
    read_head = 0;
    write_head = 0;
    w_txn_index = 0;
    r_index = 0;
    w_match_index = 0;
    b_index = 0;
    ar_pending = null;
    aw_pending = null;
    w_pending = 0;
    pipe_w_valid = 0;
    model_r_valid = 0;
    model_b_valid = 0;
    reads_in_flight = 0;
    writes_in_flight = 0;
    read_idle_since = cycle;
    write_idle_since = cycle;
    last_b_cycle = -1;
    answered_beat_cycle = -1;
    timeout_prev = 0;
    quarantine_check_cycle = -1;
    quarantine_prev = 0;
    quiet_quarantine_cycles = 0;
    open_prev = 0;
    missing_timeout_reported = 0;
    quiet_quarantine_reported = 0;
  endfunction

  // drive every input for the coming clock edge
  function automatic void drive();
    rst_n = !reset_active;
    i_abort = abort_request;
    i_abort_fill = abort_fill;
    abort_request = 0;
    i_ctrl = ctrl;

    if (!pipe_ar_valid && read_queue.size() > 0 && chance(pipe_ar_pct)) begin
      pipe_ar_valid = 1;
      pipe_ar = read_queue.pop_front();
    end
    if (!pipe_aw_valid && write_queue.size() > 0 && (!pipe_serial_writes || !writes_open()) &&
        chance(pipe_aw_pct)) begin
      pipe_aw_valid = 1;
      pipe_aw = write_queue.pop_front();
    end
    while (w_txn_index < writes.size() &&
           writes[w_txn_index].pipe_cycle.size() == int'(writes[w_txn_index].request.len) + 1)
    w_txn_index++;
    if (!pipe_w_valid && !pipe_w_hold && w_txn_index < writes.size() && chance(pipe_w_pct)) begin
      write_txn txn;
      int beat;
      txn = writes[w_txn_index];
      beat = txn.pipe_cycle.size();
      pipe_w_valid = 1;
      pipe_w.data = txn.data[beat];
      pipe_w.strb = txn.strb[beat];
      pipe_w.last = beat == int'(txn.request.len);
    end
    i_ar_valid = pipe_ar_valid;
    i_ar = pipe_ar_valid ? pipe_ar : noise_request();
    i_aw_valid = pipe_aw_valid;
    i_aw = pipe_aw_valid ? pipe_aw : noise_request();
    i_w_valid = pipe_w_valid;
    i_w = pipe_w_valid ? pipe_w : noise_beat();
    i_r_ready = chance(pipe_r_ready_pct);
    i_b_ready = chance(pipe_b_ready_pct);

    if (reset_active) begin
      arready = 0;
      awready = 0;
      wready = 0;
      rvalid = 0;
      bvalid = 0;
      rid = '0;
      bid = '0;
      rdata = random_data();
      rresp = 2'(random_below(4));
      rlast = 1'(random_below(2));
      bresp = 2'(random_below(4));
      return;
    end

    arready = !ar_stuck && chance(ar_ready_pct);
    awready = !aw_stuck && chance(aw_ready_pct);
    if (w_ready_every > 0) wready = !w_stuck && cycle % w_ready_every == 0;
    else wready = !w_stuck && chance(w_ready_pct);

    if (!model_r_valid && !r_hang && r_index < bus_reads.size()) begin
      bus_read head;
      head = bus_reads[r_index];
      if (head.accepted && cycle >= head.ready_cycle && chance(100 - r_gap_pct)) begin
        model_r_valid = 1;
        model_r_data  = random_data();
        model_r_resp  = region_resp(beat_address(head.request, head.beats));
        model_r_last  = head.beats == int'(head.request.len);
      end
    end
    rvalid = model_r_valid;
    rid = '0;
    rdata = model_r_valid ? model_r_data : random_data();
    rresp = model_r_valid ? model_r_resp : 2'(random_below(4));
    rlast = model_r_valid ? model_r_last : 1'(random_below(2));

    for (int i = b_index; i < bus_writes.size(); i++) begin
      bus_write burst;
      burst = bus_writes[i];
      if (burst.accepted && burst.beats == int'(burst.request.len) + 1 && burst.b_ready_cycle < 0)
        burst.b_ready_cycle = cycle + random_range(b_latency_min, b_latency_max);

      // protocol violation on request: the chosen write is answered ahead of its WLAST
      if (i == early_b_write && burst.accepted && burst.beats == early_b_beats &&
          burst.b_ready_cycle < 0)
        burst.b_ready_cycle = cycle;
    end
    if (!model_b_valid && b_index < bus_writes.size()) begin
      bus_write head;
      head = bus_writes[b_index];
      if (head.b_ready_cycle >= 0) begin
        if (cycle >= head.b_ready_cycle && !b_hang) begin
          model_b_valid = 1;
          model_b_resp  = write_resp(head.request);
        end
      end
    end
    bvalid = model_b_valid;
    bid = '0;
    bresp = model_b_valid ? model_b_resp : 2'(random_below(4));
  endfunction

  function automatic void check_request_fields(string channel, logic [MAXI_ID_W-1:0] id,
                                               logic [1:0] burst, logic lock, logic [3:0] cache,
                                               logic [2:0] prot, logic [3:0] qos);
    if (id != '0) fail($sformatf("%0sID %0d, expected 0", channel, id));
    if (burst != BURST_INCR) fail($sformatf("%0sBURST %0d, expected INCR", channel, burst));
    if (lock != 0) fail($sformatf("%0sLOCK set", channel));
    if (cache != 4'b0000) fail($sformatf("%0sCACHE %b, expected 0000", channel, cache));
    if (prot != PROT_VALUE) fail($sformatf("%0sPROT %b, expected 010", channel, prot));
    if (qos != 4'b0000) fail($sformatf("%0sQOS %b, expected 0000", channel, qos));
  endfunction

  // pair a new bus address with the oldest pipe request that may still reach the bus
  function automatic read_txn match_read(axi_areq_t request);
    for (int i = 0; i < reads.size(); i++) begin
      read_txn txn;
      txn = reads[i];
      if (txn.issued || txn.done || txn.quarantined || txn.abandon == STRICT) continue;
      if (txn.request == request) begin
        txn.issued = 1;
        return txn;
      end
      if (txn.abandon == LOOSE) continue;
      fail($sformatf(
           "AR %0s, expected the pipe request %0s", request_text(request), request_text(txn.request)
           ));
      return null;
    end
    fail($sformatf("AR %0s matches no open pipe request", request_text(request)));
    return null;
  endfunction

  function automatic write_txn match_write(axi_areq_t request);
    for (int i = 0; i < writes.size(); i++) begin
      write_txn txn;
      txn = writes[i];
      if (txn.issued || txn.done || txn.quarantined || txn.abandon == STRICT) continue;
      if (txn.request == request) begin
        txn.issued = 1;
        return txn;
      end
      if (txn.abandon == LOOSE) continue;
      fail($sformatf(
           "AW %0s, expected the pipe request %0s", request_text(request), request_text(txn.request)
           ));
      return null;
    end
    fail($sformatf("AW %0s matches no open pipe request", request_text(request)));
    return null;
  endfunction

  function automatic void check_w_beat(bus_write burst, int beat, bus_beat_t seen);
    write_txn txn;
    bit last_expected;
    last_expected = beat == int'(burst.request.len);
    if (seen.beat.last != last_expected)
      fail(
          $sformatf(
          "WLAST %0d on beat %0d of a burst with AWLEN %0d", seen.beat.last, beat, burst.request.len
          ));
    txn = burst.txn;
    if (txn == null) return;
    if (txn.abandon == STRICT && !txn.keep_data && seen.first_cycle > txn.abandon_cycle + 1) begin
      if (seen.beat.strb != '0)
        fail($sformatf(
             "W beat %0d of an abandoned burst (%0s) sent with WSTRB %04h, expected 0",
             beat,
             request_text(
                 txn.request
             ),
             seen.beat.strb
             ));
      return;
    end
    if (txn.abandon != KEEP && !txn.keep_data && seen.beat.strb == '0) return;
    if (beat >= txn.pipe_cycle.size() || txn.pipe_cycle[beat] > seen.first_cycle) begin
      fail($sformatf(
           "W beat %0d of %0s on the bus before the pipe supplied it",
           beat,
           request_text(
               txn.request
           )
           ));
      return;
    end
    if (seen.beat.strb != txn.strb[beat])
      fail($sformatf(
           "WSTRB %04h on beat %0d of %0s, expected %04h",
           seen.beat.strb,
           beat,
           request_text(
               txn.request
           ),
           txn.strb[beat]
           ));
    for (int b = 0; b < DATA_BYTES; b++)
    if (txn.strb[beat][b] && seen.beat.data[b*8+:8] != txn.data[beat][b*8+:8]) begin
      fail($sformatf(
           "WDATA %032h on beat %0d of %0s, expected %032h",
           seen.beat.data,
           beat,
           request_text(
               txn.request
           ),
           txn.data[beat]
           ));
      break;
    end
  endfunction

  function automatic void match_w_beats();
    while (w_beats.size() > 0 && w_match_index < bus_writes.size()) begin
      bus_write  burst;
      bus_beat_t seen;
      burst = bus_writes[w_match_index];
      if (burst.withdrawn) begin
        w_match_index++;
        continue;
      end
      seen = w_beats.pop_front();
      check_w_beat(burst, burst.beats, seen);
      burst.own_cycle = seen.taken_cycle;
      if (w_match_index < b_index) answered_beat_cycle = seen.taken_cycle;
      burst.beats++;
      if (burst.beats == int'(burst.request.len) + 1) w_match_index++;
    end
    foreach (w_beats[i])
    if (w_beats[i].in_quarantine) begin
      fail("W beat sent in quarantine for a burst whose AW was never issued");
      w_beats[i].in_quarantine = 0;
    end
  endfunction

  function automatic void mark_abandon(int read_kind, int write_kind);
    for (int i = read_head; i < reads.size(); i++) begin
      read_txn txn;
      int kind;
      txn = reads[i];
      if (txn.done || txn.quarantined) continue;
      kind = txn.accept_cycle == cycle && read_kind == STRICT ? LOOSE : read_kind;
      if (kind > txn.abandon) begin
        txn.abandon = kind;
        txn.abandon_cycle = cycle;
      end
    end
    for (int i = write_head; i < writes.size(); i++) begin
      write_txn txn;
      int kind;
      txn = writes[i];
      if (txn.done || txn.quarantined) continue;
      kind = txn.accept_cycle == cycle && write_kind == STRICT ? LOOSE : write_kind;
      if (kind > txn.abandon) begin
        txn.abandon = kind;
        txn.abandon_cycle = cycle;
      end
    end
  endfunction

  function automatic void check_read_beat();
    read_txn txn;
    int beat;
    bit timeout_beat;
    if (read_head >= reads.size()) begin
      fail($sformatf("R beat (err %0s) with no open read", o_r.err.name()));
      return;
    end
    txn = reads[read_head];
    beat = txn.delivered;
    timeout_beat = o_r.err == AXR_TIMEOUT;
    if (o_r.refused != (timeout_beat && txn.quarantined))
      fail($sformatf("R beat %0d of %0s: refused %0b, accepted in quarantine %0b", beat,
                     request_text(txn.request), o_r.refused, txn.quarantined));
    if (timeout_beat) begin
      if (!txn.quarantined && txn.abandon == KEEP)
        fail($sformatf(
             "R beat %0d of %0s is TIMEOUT, but no timeout or abort happened",
             beat,
             request_text(
                 txn.request
             )
             ));
      txn.timed_out = 1;
    end else if (txn.timed_out) begin
      fail($sformatf(
           "R beat %0d of %0s is %0s after a TIMEOUT beat",
           beat,
           request_text(
               txn.request
           ),
           o_r.err.name()
           ));
    end else if (txn.quarantined) begin
      fail($sformatf(
           "read %0s accepted in quarantine got %0s, expected TIMEOUT",
           request_text(
               txn.request
           ),
           o_r.err.name()
           ));
    end else if (beat >= txn.bus_data.size()) begin
      fail($sformatf(
           "R beat %0d of %0s (err %0s) delivered before the bus returned it%0s",
           beat,
           request_text(
               txn.request
           ),
           o_r.err.name(),
           txn.abandon != KEEP ? ", expected TIMEOUT" : ""
           ));
    end else if (txn.abandon == STRICT && txn.bus_cycle[beat] >= txn.abandon_cycle) begin
      fail($sformatf(
           "late R beat %0d of abandoned %0s passed to the pipe as %0s",
           beat,
           request_text(
               txn.request
           ),
           o_r.err.name()
           ));
    end else begin
      if (o_r.err != map_resp(txn.bus_resp[beat]))
        fail($sformatf(
             "R beat %0d of %0s: err %0s, expected %0s (RRESP %b)",
             beat,
             request_text(
                 txn.request
             ),
             o_r.err.name(),
             map_resp(
                 txn.bus_resp[beat]
             ).name(),
             txn.bus_resp[beat]
             ));
      if (o_r.data != txn.bus_data[beat])
        fail($sformatf(
             "R beat %0d of %0s: data %032h, expected %032h",
             beat,
             request_text(
                 txn.request
             ),
             o_r.data,
             txn.bus_data[beat]
             ));
    end
    if (o_r.err == AXR_SLVERR) slverr_now = 1;
    if (o_r.err == AXR_DECERR) decerr_now = 1;
    if (o_r.err == AXR_SLVERR) slverr_delivered++;
    if (o_r.err == AXR_DECERR) decerr_delivered++;
    if (verbose)
      $display(
          "  %0d: pipe R beat %0d of %0s err %0s last %0d",
          cycle,
          beat,
          request_text(
              txn.request
          ),
          o_r.err.name(),
          o_r.last
      );
    txn.delivered++;
    if (beat == int'(txn.request.len)) begin
      if (!o_r.last)
        fail($sformatf("R beat %0d of %0s lacks last", beat, request_text(txn.request)));
      txn.done = 1;
      read_head++;
    end else if (o_r.last) begin
      if (!timeout_beat)
        fail($sformatf(
             "last on R beat %0d of %0s with len %0d",
             beat,
             request_text(
                 txn.request
             ),
             txn.request.len
             ));
      txn.done = 1;
      read_head++;
    end
  endfunction

  function automatic void check_b();
    write_txn txn;
    if (write_head >= writes.size()) begin
      fail($sformatf("B (err %0s) with no open write", o_b_err.name()));
      return;
    end
    txn = writes[write_head];
    if (o_b_refused != ((o_b_err == AXR_TIMEOUT) && txn.quarantined))
      fail($sformatf("B of %0s: refused %0b, accepted in quarantine %0b", request_text(txn.request),
                     o_b_refused, txn.quarantined));
    if (o_b_err == AXR_TIMEOUT) begin
      if (!txn.quarantined && txn.abandon == KEEP)
        fail($sformatf(
             "B of %0s is TIMEOUT, but no timeout or abort happened", request_text(txn.request)));
      txn.timed_out = 1;
    end else if (txn.quarantined) begin
      fail($sformatf(
           "write %0s accepted in quarantine got %0s, expected TIMEOUT",
           request_text(
               txn.request
           ),
           o_b_err.name()
           ));
    end else if (!txn.bus_b) begin
      fail($sformatf(
           "B of %0s (err %0s) delivered before the bus answered%0s",
           request_text(
               txn.request
           ),
           o_b_err.name(),
           txn.abandon != KEEP ? ", expected TIMEOUT" : ""
           ));
    end else if (txn.abandon == STRICT && txn.bus_b_cycle >= txn.abandon_cycle) begin
      fail($sformatf(
           "late B of abandoned %0s passed to the pipe as %0s",
           request_text(
               txn.request
           ),
           o_b_err.name()
           ));
    end else if (o_b_err != map_resp(txn.bus_bresp)) begin
      fail($sformatf(
           "B of %0s: err %0s, expected %0s (BRESP %b)",
           request_text(
               txn.request
           ),
           o_b_err.name(),
           map_resp(
               txn.bus_bresp
           ).name(),
           txn.bus_bresp
           ));
    end
    if (o_b_err == AXR_SLVERR) slverr_now = 1;
    if (o_b_err == AXR_DECERR) decerr_now = 1;
    if (o_b_err == AXR_SLVERR) slverr_delivered++;
    if (o_b_err == AXR_DECERR) decerr_delivered++;
    if (verbose)
      $display("  %0d: pipe B of %0s err %0s", cycle, request_text(txn.request), o_b_err.name());
    txn.done = 1;
    write_head++;
  endfunction

  function automatic void observe_reset();
    if (verbose)
      $display(
          "  %0d: reset, pipe ar %0d aw %0d w %0d, bus ar %0d aw %0d w %0d",
          cycle,
          i_ar_valid,
          i_aw_valid,
          i_w_valid,
          arvalid,
          awvalid,
          wvalid
      );
    if (o_ar_ready || o_r_valid || o_aw_ready || o_w_ready || o_b_valid)
      fail($sformatf(
           "pipe ready/valid high in reset (ar_ready %0d r_valid %0d aw_ready %0d w_ready %0d b_valid %0d)",
           o_ar_ready,
           o_r_valid,
           o_aw_ready,
           o_w_ready,
           o_b_valid
           ));
    if (arvalid || awvalid || wvalid || rready || bready)
      fail($sformatf(
           "bus ready/valid high in reset (ar %0d aw %0d w %0d rready %0d bready %0d)",
           arvalid,
           awvalid,
           wvalid,
           rready,
           bready
           ));
    if (valid_prev) resets_with_valid++;
    valid_prev = 0;
    clear_state();
    reset_release_cycle = cycle + 1;
  endfunction

  function automatic void observe();
    bit open_now;
    bit ar_hs;
    bit aw_hs;
    bit w_hs;
    bit r_hs;
    bit b_hs;
    bit read_was_open;
    bit write_was_open;
    int read_since_before;
    int write_since_before;

    open_now   = pipe_open() || bus_open();
    slverr_now = 0;
    decerr_now = 0;

    // A handshake in the cycle the count runs out does not save the transaction, so this
    // cycle's timeout is checked against the state before its handshakes.
    read_was_open = reads_open() || read_bus_open();
    write_was_open = write_bus_open();
    read_since_before = read_idle_since;
    write_since_before = write_idle_since;

    // bus read address
    if (arvalid) begin
      axi_areq_t request;
      request.addr = araddr;
      request.len  = arlen;
      request.size = arsize;
      check_request_fields("AR", arid, arburst, arlock, arcache, arprot, arqos);
      if (ar_pending == null) begin
        bus_read record;
        if (o_quarantine) fail($sformatf("new AR %0s in quarantine", request_text(request)));
        record = new;
        record.request = request;
        record.valid_cycle = cycle;
        record.txn = match_read(request);
        bus_reads.push_back(record);
        ar_pending = record;
      end else if (ar_pending.request != request) begin
        fail($sformatf(
             "AR payload changed from %0s to %0s before ARREADY",
             request_text(
                 ar_pending.request
             ),
             request_text(
                 request
             )
             ));
        ar_pending.request = request;
      end
    end else if (ar_pending != null) begin
      fail($sformatf("ARVALID dropped before ARREADY (%0s)", request_text(ar_pending.request)));
      ar_pending.withdrawn = 1;
      if (bus_reads[r_index] == ar_pending) r_index++;
      ar_pending = null;
    end
    ar_hs = arvalid && arready;
    if (ar_hs) begin
      ar_pending.accepted = 1;
      ar_pending.accept_cycle = cycle;
      ar_pending.ready_cycle = cycle + random_range(r_latency_min, r_latency_max);
      ar_pending = null;
      // the timeout runs for the oldest open read, so a younger read's handshake does not count
      if (reads_in_flight == 0) read_idle_since = cycle;
      reads_in_flight++;
      if (reads_in_flight > IN_FLIGHT)
        fail($sformatf("%0d reads in flight on the bus, limit %0d", reads_in_flight, IN_FLIGHT));
      if (reads_in_flight > max_reads_in_flight) max_reads_in_flight = reads_in_flight;
    end

    // bus read data
    r_hs = rvalid && rready;
    if (r_hs) begin
      bus_read head;
      head = bus_reads[r_index];
      if (rid != '0) fail("model RID");
      if (head.txn != null) begin
        head.txn.bus_data.push_back(rdata);
        head.txn.bus_resp.push_back(rresp);
        head.txn.bus_cycle.push_back(cycle);
      end
      head.beats++;
      model_r_valid   = 0;
      read_idle_since = cycle;
      if (rlast) begin
        r_index++;
        reads_in_flight--;
        while (r_index < bus_reads.size() && bus_reads[r_index].withdrawn) r_index++;
      end else if (r_hang_after >= 0 && head.beats == r_hang_after) begin
        r_hang = 1;
      end
    end

    // bus write address
    if (awvalid) begin
      axi_areq_t request;
      request.addr = awaddr;
      request.len  = awlen;
      request.size = awsize;
      check_request_fields("AW", awid, awburst, awlock, awcache, awprot, awqos);
      if (aw_pending == null) begin
        bus_write record;
        if (o_quarantine) fail($sformatf("new AW %0s in quarantine", request_text(request)));
        record = new;
        record.request = request;
        record.txn = match_write(request);
        record.b_ready_cycle = -1;
        record.valid_cycle = cycle;
        record.own_cycle = cycle;
        bus_writes.push_back(record);
        aw_pending = record;
      end else if (aw_pending.request != request) begin
        fail($sformatf(
             "AW payload changed from %0s to %0s before AWREADY",
             request_text(
                 aw_pending.request
             ),
             request_text(
                 request
             )
             ));
        aw_pending.request = request;
      end
    end else if (aw_pending != null) begin
      fail($sformatf("AWVALID dropped before AWREADY (%0s)", request_text(aw_pending.request)));
      aw_pending.withdrawn = 1;
      aw_pending = null;
    end
    aw_hs = awvalid && awready;
    if (aw_hs) begin
      aw_pending.accepted = 1;
      aw_pending.accept_cycle = cycle;
      aw_pending.own_cycle = cycle;
      aw_pending = null;
      writes_in_flight++;
      if (writes_in_flight > IN_FLIGHT)
        fail($sformatf("%0d writes in flight on the bus, limit %0d", writes_in_flight, IN_FLIGHT));
      if (writes_in_flight > max_writes_in_flight) max_writes_in_flight = writes_in_flight;
    end

    // bus write data
    if (wvalid) begin
      axi_wreq_t beat;
      beat.data = wdata;
      beat.strb = wstrb;
      beat.last = wlast;
      if (!w_pending) begin
        w_pending = 1;
        w_held = beat;
        w_first_cycle = cycle;
        w_first_in_quarantine = o_quarantine;
      end else if (w_held != beat) begin
        fail($sformatf(
             "W payload changed before WREADY (strb %04h last %0d -> strb %04h last %0d)",
             w_held.strb,
             w_held.last,
             beat.strb,
             beat.last
             ));
        w_held = beat;
      end
    end else if (w_pending) begin
      fail("WVALID dropped before WREADY");
      w_pending = 0;
    end
    w_hs = wvalid && wready;
    if (w_hs) begin
      bus_beat_t seen;
      seen.beat = w_held;
      seen.first_cycle = w_first_cycle;
      seen.taken_cycle = cycle;
      seen.in_quarantine = w_first_in_quarantine;
      w_beats.push_back(seen);
      w_pending = 0;
      if (wlast && w_slow_after_last > 0) begin
        w_ready_every = w_slow_after_last;
        w_slow_after_last = 0;
      end
      if (w_stuck_after >= 0 && w_match_index < bus_writes.size() &&
          bus_writes[w_match_index].beats + 1 == w_stuck_after && !wlast)
        w_stuck = 1;
    end
    match_w_beats();

    // bus write response
    b_hs = bvalid && bready;
    if (b_hs) begin
      bus_write head;
      head = bus_writes[b_index];
      if (head.txn != null) begin
        head.txn.bus_b = 1;
        head.txn.bus_bresp = bresp;
        head.txn.bus_b_cycle = cycle;
      end
      head.b_done = 1;
      head.b_beats = head.beats;
      b_index++;
      while (b_index < bus_writes.size() && bus_writes[b_index].withdrawn) b_index++;
      writes_in_flight--;
      model_b_valid = 0;
      last_b_cycle = cycle;
      if (b_hang_after > 0) begin
        b_hang_after--;
        if (b_hang_after == 0) b_hang = 1;
      end
    end

    // The write timeout runs for the oldest write still waiting for its B, so the handshakes
    // of younger writes do not count. A write answered ahead of its WLAST keeps the count
    // running while it owes beats, and each of those beats restarts it.
    if (b_index < bus_writes.size() || w_match_index < bus_writes.size()) begin
      write_idle_since = last_b_cycle;
      if (answered_beat_cycle > write_idle_since) write_idle_since = answered_beat_cycle;
      if (b_index < bus_writes.size() && bus_writes[b_index].own_cycle > write_idle_since)
        write_idle_since = bus_writes[b_index].own_cycle;
    end

    // pipe side
    if (i_ar_valid && o_ar_ready) begin
      read_txn txn;
      txn = new;
      txn.request = pipe_ar;
      txn.accept_cycle = cycle;
      txn.quarantined = o_quarantine;
      if (!reads_open() && !read_bus_open()) read_idle_since = cycle;
      reads.push_back(txn);
      pipe_ar_valid = 0;
    end
    if (o_r_valid && i_r_ready) check_read_beat();
    if (i_aw_valid && o_aw_ready) begin
      write_txn txn;
      txn = new;
      txn.request = pipe_aw;
      txn.accept_cycle = cycle;
      txn.quarantined = o_quarantine;
      for (int j = 0; j <= int'(pipe_aw.len); j++) begin
        txn.data.push_back(random_data());
        txn.strb.push_back(chance(70) ? '1 : DATA_BYTES'(random_data()));
      end
      if (!writes_open() && !write_bus_open()) write_idle_since = cycle;
      writes.push_back(txn);
      pipe_aw_valid = 0;
    end
    if (i_w_valid && o_w_ready) begin
      writes[w_txn_index].pipe_cycle.push_back(cycle);
      pipe_w_valid = 0;
    end
    if (o_b_valid && i_b_ready) check_b();

    // events
    if (|o_evt_slverr) slverr_pulses++;
    if (|o_evt_decerr) decerr_pulses++;
    slverr_events += $countones(o_evt_slverr);
    decerr_events += $countones(o_evt_decerr);
    if (slverr_now) slverr_cycles++;
    if (decerr_now) decerr_cycles++;
    if (verbose && (|o_evt_slverr || |o_evt_decerr || o_evt_timeout || i_abort))
      $display(
          "  %0d: evt slverr %0d decerr %0d timeout %0d abort %0d",
          cycle,
          o_evt_slverr,
          o_evt_decerr,
          o_evt_timeout,
          i_abort
      );
    if (verbose && (arvalid && arready))
      $display("  %0d: bus AR addr %010h len %0d", cycle, araddr, arlen);
    if (verbose && r_hs) $display("  %0d: bus R resp %b last %0d", cycle, rresp, rlast);
    if (verbose && (awvalid && awready)) $display("  %0d: bus AW", cycle);
    if (verbose && w_hs) $display("  %0d: bus W strb %04h last %0d", cycle, wstrb, wlast);
    if (verbose && b_hs) $display("  %0d: bus B resp %b", cycle, bresp);
    if (verbose && o_quarantine != quarantine_prev)
      $display("  %0d: quarantine %0d", cycle, o_quarantine);
    if (o_quarantine && !quarantine_prev) begin
      quarantine_enter_cycle  = cycle;
      quiet_quarantine_cycles = 0;
    end
    if (o_evt_timeout) begin
      bit read_due;
      bit write_due;
      timeout_events++;
      if (timeout_prev) fail("o_evt_timeout high for more than one cycle");
      last_timeout_cycle = cycle;
      last_read_gap = cycle - read_since_before;
      last_write_gap = cycle - write_since_before;
      read_due = read_was_open && last_read_gap >= timeout_cycles - 1;
      write_due = write_was_open && last_write_gap >= timeout_cycles - 1;
      if (!read_due && !write_due && !o_quarantine)
        fail($sformatf(
             "timeout after %0d idle read cycles and %0d idle write cycles, AXI_TIMEOUT %0d",
             last_read_gap,
             last_write_gap,
             timeout_cycles
             ));
      mark_abandon(read_due ? STRICT : LOOSE, write_due ? STRICT : LOOSE);
      quarantine_check_cycle = cycle + 2;
    end
    timeout_prev = o_evt_timeout;
    if (i_abort && open_now) begin
      mark_abandon(STRICT, STRICT);
      // an abort that does not pad leaves the owed beats with their data
      for (int i = write_head; i < writes.size(); i++) begin
        if (writes[i].abandon_cycle == cycle && !i_abort_fill) writes[i].keep_data = 1;
      end
      quarantine_check_cycle = cycle + 2;
    end

    // missing timeout
    if (!o_quarantine && !missing_timeout_reported) begin
      if (read_bus_open() && cycle - read_idle_since > timeout_cycles + 4 &&
          last_timeout_cycle < read_idle_since) begin
        fail($sformatf(
             "no timeout after %0d cycles without a read handshake, AXI_TIMEOUT %0d",
             cycle - read_idle_since,
             timeout_cycles
             ));
        missing_timeout_reported = 1;
      end
      if (write_bus_open() && cycle - write_idle_since > timeout_cycles + 4 &&
          last_timeout_cycle < write_idle_since) begin
        fail($sformatf(
             "no timeout %0d cycles after the count of the oldest open write started, AXI_TIMEOUT %0d",
             cycle - write_idle_since,
             timeout_cycles
             ));
        missing_timeout_reported = 1;
      end
    end

    // quarantine
    if (cycle == quarantine_check_cycle && !o_quarantine && bus_open())
      fail("no quarantine two cycles after a timeout or abort with bus transactions open");
    if (o_quarantine) begin
      if (!rready) fail("RREADY low in quarantine");
      if (!bready) fail("BREADY low in quarantine");
      if (bus_open() || pipe_open()) quiet_quarantine_cycles = 0;
      else quiet_quarantine_cycles++;
      if (quiet_quarantine_cycles > 4 && !quiet_quarantine_reported) begin
        fail("quarantine held with nothing open on the bus or the pipe");
        quiet_quarantine_reported = 1;
      end
    end
    if (quarantine_prev && !o_quarantine) begin
      quarantine_exit_cycle = cycle;
      if (bus_open()) fail("quarantine ended with bus transactions still open");
    end
    quarantine_prev = o_quarantine;

    // idle
    if (o_idle && o_quarantine && bus_open()) fail("o_idle high in quarantine");
    if (o_idle && open_now && open_prev) fail("o_idle high with transactions open");
    open_prev  = open_now;
    valid_prev = arvalid || awvalid || wvalid;
  endfunction

  always @(negedge clk) begin
    inject_cycle = cycle;
    drive();
    #1;
    if (!rst_n) observe_reset();
    else observe();
    cycle++;
  end

  // test steps
  task automatic step(int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic void defaults();
    ctrl.posted_writes = 1;
    ctrl.wdog_budget = WDOG_BUDGET_RESET;
    timeout_cycles = 200;
    ctrl.axi_timeout = 32'(timeout_cycles);
    ar_ready_pct = 70;
    aw_ready_pct = 70;
    w_ready_pct = 70;
    r_gap_pct = 10;
    r_latency_min = 0;
    r_latency_max = 8;
    b_latency_min = 0;
    b_latency_max = 8;
    ar_stuck = 0;
    aw_stuck = 0;
    w_stuck = 0;
    r_hang = 0;
    b_hang = 0;
    w_stuck_after = -1;
    r_hang_after = -1;
    b_hang_after = 0;
    w_ready_every = 0;
    w_slow_after_last = 0;
    early_b_write = -1;
    early_b_beats = 0;
    pipe_ar_pct = 80;
    pipe_aw_pct = 80;
    pipe_w_pct = 80;
    pipe_r_ready_pct = 85;
    pipe_b_ready_pct = 85;
    pipe_w_hold = 0;
    pipe_serial_writes = 0;
  endfunction

  function automatic void set_timeout(int value);
    timeout_cycles   = value;
    ctrl.axi_timeout = 32'(value);
  endfunction

  task automatic reset_all(int count);
    reset_active = 1;
    step(count);
    reset_active = 0;
    step(1);
  endtask

  function automatic bit wanted(string name);
    return only_test == "" || only_test == name;
  endfunction

  task automatic begin_test(string name, int seed);
    test_name   = name;
    test_seed   = seed;
    test_errors = 0;
    seed_random(seed);
    defaults();
    read_queue.delete();
    write_queue.delete();
    pipe_ar_valid = 0;
    pipe_aw_valid = 0;
    max_reads_in_flight = 0;
    max_writes_in_flight = 0;
    timeout_events = 0;
    last_timeout_cycle = -1;
    quarantine_enter_cycle = -1;
    slverr_pulses = 0;
    decerr_pulses = 0;
    slverr_events = 0;
    decerr_events = 0;
    slverr_delivered = 0;
    decerr_delivered = 0;
    slverr_cycles = 0;
    decerr_cycles = 0;
    quarantine_exit_cycle = -1;
    reset_all(4);
    resets_with_valid = 0;
  endtask

  function automatic bit quiet();
    return !pipe_busy() && !bus_open() && !o_quarantine;
  endfunction

  task automatic drain(int limit);
    int waited;
    waited = 0;
    while (!quiet() && waited < limit) begin
      step(1);
      waited++;
    end
    if (!quiet()) begin
      fail($sformatf(
           "not drained after %0d cycles: reads %0d/%0d answered, writes %0d/%0d answered, bus reads in flight %0d, bus writes in flight %0d, quarantine %0d, queued %0d/%0d",
           limit,
           read_head,
           reads.size(),
           write_head,
           writes.size(),
           reads_in_flight,
           writes_in_flight,
           o_quarantine,
           read_queue.size(),
           write_queue.size()
           ));
      return;
    end
    step(3);
    if (!o_idle) fail("o_idle low three cycles after everything drained");
  endtask

  task automatic end_test();
    if (slverr_pulses != slverr_cycles)
      fail($sformatf(
           "%0d o_evt_slverr pulses in %0d cycles that delivered SLVERR",
           slverr_pulses,
           slverr_cycles
           ));
    if (decerr_pulses != decerr_cycles)
      fail($sformatf(
           "%0d o_evt_decerr pulses in %0d cycles that delivered DECERR",
           decerr_pulses,
           decerr_cycles
           ));
    if (w_beats.size() > 0) fail($sformatf("%0d W beats on the bus without an AW", w_beats.size()));
    begin
      int read_beats;
      int write_beats;
      read_beats  = 0;
      write_beats = 0;
      foreach (reads[i]) read_beats += reads[i].delivered;
      foreach (bus_writes[i]) write_beats += bus_writes[i].beats;
      $display("  %0d reads (%0d beats) and %0d writes (%0d bus beats) answered, cycle %0d",
               read_head, read_beats, write_head, write_beats, cycle);
    end
    if (test_errors == 0) begin
      tests_passed++;
      $display("PASS %0s seed %0d", test_name, test_seed);
    end else begin
      tests_failed++;
      $display("FAIL %0s seed %0d (%0d mismatches)", test_name, test_seed, test_errors);
    end
  endtask

  task automatic wait_timeout(int limit);
    int start;
    start = timeout_events;
    repeat (limit) begin
      if (timeout_events != start) return;
      step(1);
    end
    fail($sformatf("no o_evt_timeout within %0d cycles", limit));
  endtask

  function automatic void check_timeout_delay(string what, int gap);
    $display("  %0s: timeout %0d cycles after the last handshake, AXI_TIMEOUT %0d", what, gap,
             timeout_cycles);
    if (gap < timeout_cycles - 1 || gap > timeout_cycles + 3)
      fail($sformatf(
           "%0s timed out %0d cycles after the last handshake, expected %0d..%0d",
           what,
           gap,
           timeout_cycles - 1,
           timeout_cycles + 3
           ));
  endfunction

  // The count restarts from zero in the cycle after a handshake, so o_evt_timeout comes
  // AXI_TIMEOUT + 1 cycles after the handshake (AXI_TIMEOUT after AWVALID rising) and
  // o_quarantine one cycle later.
  function automatic void check_write_count(string what, int start);
    int gap;
    gap = last_timeout_cycle - start;
    $display("  %0s: count started at cycle %0d, timeout %0d cycles later, AXI_TIMEOUT %0d", what,
             start, gap, timeout_cycles);
    if (gap < timeout_cycles - 1 || gap > timeout_cycles + 1)
      fail($sformatf(
           "%0s timed out %0d cycles after its count started at cycle %0d, expected %0d..%0d",
           what,
           gap,
           start,
           timeout_cycles - 1,
           timeout_cycles + 1
           ));
    if (quarantine_enter_cycle != last_timeout_cycle + 1)
      fail($sformatf(
           "quarantine entered at cycle %0d after the timeout at cycle %0d",
           quarantine_enter_cycle,
           last_timeout_cycle
           ));
  endfunction

  function automatic void expect_read_timeout(read_txn txn);
    if (!txn.done) fail($sformatf("read %0s not answered", request_text(txn.request)));
    else if (!txn.timed_out)
      fail($sformatf("read %0s not answered with TIMEOUT", request_text(txn.request)));
  endfunction

  function automatic void expect_write_timeout(write_txn txn);
    if (!txn.done) fail($sformatf("write %0s not answered", request_text(txn.request)));
    else if (!txn.timed_out)
      fail($sformatf("write %0s not answered with TIMEOUT", request_text(txn.request)));
  endfunction

  // requests sent while quarantined must be answered at once and never reach the bus
  task automatic quarantine_requests();
    int reads_before;
    int writes_before;
    int bus_reads_before;
    int bus_writes_before;
    reads_before = reads.size();
    writes_before = writes.size();
    bus_reads_before = bus_reads.size();
    bus_writes_before = bus_writes.size();
    read_queue.push_back(make_request(4'h2, 1, 4));
    write_queue.push_back(make_request(4'h2, 1, 4));
    step(40);
    if (!o_quarantine) fail("quarantine ended while the target still owes a response");
    if (reads.size() != reads_before + 1 || writes.size() != writes_before + 1) begin
      fail("requests in quarantine not accepted within 40 cycles");
      return;
    end
    if (!reads[reads_before].quarantined || !writes[writes_before].quarantined)
      fail("requests sent during quarantine were accepted outside quarantine");
    expect_read_timeout(reads[reads_before]);
    expect_write_timeout(writes[writes_before]);
    if (bus_reads.size() != bus_reads_before || bus_writes.size() != bus_writes_before)
      fail("a request accepted in quarantine reached the bus");
  endtask

  task automatic wait_quarantine_exit(int limit);
    repeat (limit) begin
      if (!o_quarantine) break;
      step(1);
    end
    if (o_quarantine) fail($sformatf("quarantine still held %0d cycles after release", limit));
  endtask

  task automatic normal_traffic(int count);
    repeat (count) begin
      read_queue.push_back(random_request(0));
      write_queue.push_back(random_request(0));
    end
    drain(20000);
  endtask

  // tests
  task automatic test_basic();
    begin_test("basic", 11);
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    r_gap_pct = 0;
    pipe_r_ready_pct = 100;
    pipe_b_ready_pct = 100;
    for (int size = 0; size <= 4; size++) begin
      read_queue.push_back(make_request(4'h1, 0, size));
      write_queue.push_back(make_request(4'h1, 0, size));
    end
    read_queue.push_back(make_request(4'h1, 15, 4));
    write_queue.push_back(make_request(4'h1, 15, 4));
    read_queue.push_back('{addr: 40'h00_8012_3000, len: 8'd255, size: 3'd4});
    write_queue.push_back('{addr: 40'h00_8012_4000, len: 8'd255, size: 3'd4});
    drain(5000);
    ar_ready_pct = 40;
    aw_ready_pct = 40;
    w_ready_pct = 40;
    r_gap_pct = 40;
    pipe_r_ready_pct = 60;
    pipe_b_ready_pct = 60;
    normal_traffic(40);
    end_test();
  endtask

  task automatic test_random(int seed);
    begin_test("random", seed);
    set_timeout(400);
    ar_ready_pct = random_range(30, 100);
    aw_ready_pct = random_range(30, 100);
    w_ready_pct = random_range(30, 100);
    r_gap_pct = random_range(0, 40);
    r_latency_max = random_range(0, 24);
    b_latency_max = random_range(0, 24);
    pipe_ar_pct = random_range(30, 100);
    pipe_aw_pct = random_range(30, 100);
    pipe_w_pct = random_range(50, 100);
    pipe_r_ready_pct = random_range(50, 100);
    pipe_b_ready_pct = random_range(50, 100);
    repeat (300) begin
      if (chance(50)) read_queue.push_back(random_request(30));
      else write_queue.push_back(random_request(30));
    end
    drain(200000);
    if (timeout_events != 0) fail($sformatf("%0d timeouts on a responsive target", timeout_events));
    $display("  %0d reads, %0d writes, in flight at most %0d reads and %0d writes", reads.size(),
             writes.size(), max_reads_in_flight, max_writes_in_flight);
    end_test();
  endtask

  task automatic test_errors_mapping();
    read_txn txn;
    begin_test("error_responses", 21);
    r_gap_pct = 0;
    pipe_r_ready_pct = 100;
    pipe_b_ready_pct = 100;
    read_queue.push_back(make_request(4'hE, 0, 3));
    read_queue.push_back(make_request(4'hD, 0, 3));
    read_queue.push_back(make_request(4'hE, 3, 4));
    read_queue.push_back(make_request(4'hD, 3, 4));
    read_queue.push_back('{addr: 40'h00_800C_1010, len: 8'd3, size: 3'd4});
    write_queue.push_back(make_request(4'hE, 0, 3));
    write_queue.push_back(make_request(4'hD, 0, 3));
    write_queue.push_back('{addr: 40'h00_800C_2010, len: 8'd3, size: 3'd4});
    write_queue.push_back(make_request(4'h3, 3, 4));
    drain(5000);
    if (reads.size() == 5) begin
      txn = reads[4];
      if (txn.bus_resp.size() == 4 && txn.bus_resp[2] != RESP_SLVERR)
        fail("model did not return SLVERR on the third beat");
    end
    if (writes.size() == 4 && writes[2].bus_bresp != RESP_SLVERR)
      fail("model did not return SLVERR for the burst with an erroneous third beat");
    $display("  %0d SLVERR and %0d DECERR responses delivered, %0d and %0d pulses",
             slverr_delivered, decerr_delivered, slverr_pulses, decerr_pulses);
    if (slverr_delivered < 8 || decerr_delivered < 6)
      fail("fewer error responses delivered than the stimulus produces");
    normal_traffic(30);
    end_test();
  endtask

  // a read and a write error reach the pipe in the same cycle
  task automatic test_coincident_errors();
    begin_test("coincident_errors", 22);
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    r_gap_pct = 0;
    pipe_ar_pct = 100;
    pipe_aw_pct = 100;
    pipe_w_pct = 100;
    pipe_r_ready_pct = 100;
    pipe_b_ready_pct = 100;
    for (int i = 0; i < 16; i++) begin
      read_queue.push_back(make_request(i < 8 ? 4'hE : 4'hD, 0, 4));
      write_queue.push_back(make_request(i < 8 ? 4'hE : 4'hD, 0, 4));
    end
    drain(2000);
    $display(
        "  %0d SLVERR responses in %0d cycles, %0d pulses; %0d DECERR responses in %0d cycles, %0d pulses",
        slverr_delivered, slverr_cycles, slverr_pulses, decerr_delivered, decerr_cycles,
        decerr_pulses);
    if (slverr_delivered == slverr_cycles && decerr_delivered == decerr_cycles)
      fail("no read and write error met in one cycle, the test exercised nothing");
    if (slverr_events != slverr_delivered)
      fail($sformatf(
           "%0d o_evt_slverr events for %0d SLVERR responses delivered",
           slverr_events,
           slverr_delivered
           ));
    if (decerr_events != decerr_delivered)
      fail($sformatf(
           "%0d o_evt_decerr events for %0d DECERR responses delivered",
           decerr_events,
           decerr_delivered
           ));
    end_test();
  endtask

  task automatic test_in_flight();
    begin_test("eight_in_flight", 31);
    set_timeout(2000);
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    r_gap_pct = 0;
    r_latency_min = 80;
    r_latency_max = 80;
    b_latency_min = 80;
    b_latency_max = 80;
    pipe_ar_pct = 100;
    pipe_aw_pct = 100;
    pipe_w_pct = 100;
    pipe_r_ready_pct = 100;
    pipe_b_ready_pct = 100;
    repeat (24) begin
      read_queue.push_back(make_request(4'h1, 1, 4));
      write_queue.push_back(make_request(4'h1, 1, 4));
    end
    drain(20000);
    $display("  at most %0d reads and %0d writes in flight", max_reads_in_flight,
             max_writes_in_flight);
    if (max_reads_in_flight != IN_FLIGHT)
      fail($sformatf(
           "at most %0d reads in flight on a slow target, expected %0d",
           max_reads_in_flight,
           IN_FLIGHT
           ));
    if (max_writes_in_flight != IN_FLIGHT)
      fail($sformatf(
           "at most %0d writes in flight on a slow target, expected %0d",
           max_writes_in_flight,
           IN_FLIGHT
           ));
    end_test();
  endtask

  task automatic test_read_timeout(bit mid_burst);
    read_txn txn;
    begin_test(mid_burst ? "read_timeout_mid_burst" : "read_timeout", mid_burst ? 42 : 41);
    set_timeout(64);
    normal_traffic(4);
    if (mid_burst) r_hang_after = 2;
    else r_hang = 1;
    read_queue.push_back(make_request(4'h2, 3, 4));
    wait_timeout(400);
    step(10);
    check_timeout_delay("read", last_read_gap);
    if (reads.size() > 0) begin
      txn = reads[reads.size()-1];
      expect_read_timeout(txn);
      if (mid_burst && txn.bus_data.size() != 2)
        fail($sformatf("target sent %0d beats before hanging, expected 2", txn.bus_data.size()));
    end
    if (!o_quarantine) fail("no quarantine after a read timeout");
    quarantine_requests();
    step(100);
    r_hang = 0;
    r_hang_after = -1;
    wait_quarantine_exit(60);
    normal_traffic(8);
    end_test();
  endtask

  // a silent read followed by younger reads whose addresses are taken times out from its own
  // address handshake
  task automatic test_read_timeout_behind();
    begin_test("read_timeout_behind", 43);
    set_timeout(64);
    normal_traffic(4);
    r_hang = 1;
    repeat (5) begin
      read_queue.push_back(make_request(4'h2, 1, 4));
      step(12);
    end
    wait_timeout(400);
    step(10);
    check_timeout_delay("read", last_read_gap);
    if (!o_quarantine) fail("no quarantine after a read timeout");
    quarantine_requests();
    step(100);
    r_hang = 0;
    wait_quarantine_exit(60);
    normal_traffic(8);
    end_test();
  endtask

  task automatic test_write_b_timeout();
    begin_test("write_timeout_b", 51);
    set_timeout(64);
    normal_traffic(4);
    b_hang = 1;
    write_queue.push_back(make_request(4'h2, 1, 4));
    wait_timeout(400);
    step(10);
    check_timeout_delay("write", last_write_gap);
    if (writes.size() > 0) expect_write_timeout(writes[writes.size()-1]);
    if (!o_quarantine) fail("no quarantine after a write timeout");
    quarantine_requests();
    step(100);
    b_hang = 0;
    wait_quarantine_exit(60);
    normal_traffic(8);
    end_test();
  endtask

  function automatic axi_areq_t burst_request(int index, int len);
    axi_areq_t request;
    int offset;
    offset = index * (len + 1) * 16;
    request.addr = 40'h00_8000_0000 + PA_WIDTH'(offset);
    request.len  = 8'(len);
    request.size = 3'd4;
    return request;
  endfunction

  function automatic void expect_write_ok(write_txn txn);
    if (!txn.done) fail($sformatf("write %0s not answered", request_text(txn.request)));
    else if (txn.timed_out)
      fail($sformatf("write %0s answered with TIMEOUT", request_text(txn.request)));
  endfunction

  // release every stall of the target and leave quarantine
  task automatic recover_writes();
    pipe_b_ready_pct = 85;
    quarantine_requests();
    step(100);
    w_ready_every = 0;
    w_slow_after_last = 0;
    w_ready_pct = 100;
    w_stuck = 0;
    w_stuck_after = -1;
    aw_stuck = 0;
    b_hang = 0;
    b_hang_after = 0;
    early_b_write = -1;
    wait_quarantine_exit(300);
  endtask

  // Four 8-beat bursts posted back to back. WREADY is high until the first burst's WLAST and
  // then high one cycle in forty, and no B ever comes. The first write times out from its own
  // last beat, whatever the beats of the younger writes do.
  task automatic test_write_timeout_posted();
    int first;
    int first_txn;
    int younger_beats;
    begin_test("write_timeout_posted", 54);
    set_timeout(60);
    normal_traffic(4);
    aw_ready_pct = 100;
    w_ready_pct = 100;
    pipe_aw_pct = 100;
    pipe_w_pct = 100;
    w_slow_after_last = 40;
    b_hang = 1;
    first = bus_writes.size();
    first_txn = writes.size();
    for (int i = 0; i < 4; i++) write_queue.push_back(burst_request(i, 7));
    wait_timeout(2000);
    step(10);
    if (bus_writes.size() < first + 4) begin
      fail($sformatf("%0d of 4 bursts reached the bus", bus_writes.size() - first));
    end else begin
      younger_beats = 0;
      for (int i = 1; i < 4; i++) younger_beats += bus_writes[first+i].beats;
      $display("  %0d beats of the younger writes were taken before the timeout", younger_beats);
      if (younger_beats == 0) fail("no beat of a younger write was taken, the test exercised nothing");
      check_write_count("oldest posted write", bus_writes[first].own_cycle);
    end
    for (int i = first_txn; i < writes.size(); i++) expect_write_timeout(writes[i]);
    recover_writes();
    normal_traffic(8);
    end_test();
  endtask

  // AWREADY low on the only open write while WREADY is low too: it counts from AWVALID rising
  task automatic test_write_awready_held();
    int first;
    begin_test("write_awready_held", 55);
    set_timeout(60);
    normal_traffic(4);
    aw_stuck = 1;
    w_stuck = 1;
    first = bus_writes.size();
    write_queue.push_back(burst_request(0, 3));
    wait_timeout(400);
    step(10);
    if (bus_writes.size() == first + 1) begin
      if (bus_writes[first].accepted || bus_writes[first].beats != 0)
        fail("the held write moved on the bus");
      check_write_count("write with AWREADY held low", bus_writes[first].own_cycle);
    end else begin
      fail("the write did not reach the bus");
    end
    if (writes.size() > 0) expect_write_timeout(writes[writes.size()-1]);
    if (aw_pending == null) fail("AWVALID not held after the timeout");
    recover_writes();
    normal_traffic(8);
    end_test();
  endtask

  // WREADY goes low after the third beat of the oldest write while the addresses of three
  // younger writes are taken, 15 cycles apart. The oldest counts from its third beat.
  task automatic test_write_wready_behind();
    int first;
    int first_txn;
    begin_test("write_wready_behind", 56);
    set_timeout(60);
    normal_traffic(4);
    aw_ready_pct = 100;
    w_ready_pct = 100;
    pipe_aw_pct = 100;
    pipe_w_pct = 100;
    w_stuck_after = 3;
    first = bus_writes.size();
    first_txn = writes.size();
    write_queue.push_back(burst_request(0, 7));
    for (int i = 1; i < 4; i++) begin
      step(15);
      write_queue.push_back(burst_request(i, 7));
    end
    wait_timeout(400);
    step(10);
    if (bus_writes.size() != first + 4 || !bus_writes[first+3].accepted) begin
      fail("the younger writes' addresses were not all taken");
    end else begin
      if (bus_writes[first].beats != 3)
        fail($sformatf("oldest write sent %0d beats before WREADY fell, expected 3",
                       bus_writes[first].beats));
      check_write_count("write stalled by WREADY", bus_writes[first].own_cycle);
    end
    for (int i = first_txn; i < writes.size(); i++) expect_write_timeout(writes[i]);
    if (!w_pending) fail("WVALID of the fourth beat not held after the timeout");
    recover_writes();
    for (int i = first; i < bus_writes.size(); i++)
    if (bus_writes[i].beats != int'(bus_writes[i].request.len) + 1)
      fail($sformatf("burst %0d completed with %0d beats", i - first, bus_writes[i].beats));
    normal_traffic(8);
    end_test();
  endtask

  // The memory pipe does not take a B, which waits in the manager. Alone it is no longer timed.
  // With a second write open, that write counts from the held B's handshake, which comes after
  // its own last beat.
  task automatic test_write_b_held();
    int first;
    int first_txn;
    begin_test("write_b_held", 57);
    set_timeout(60);
    normal_traffic(4);
    aw_ready_pct = 100;
    w_ready_pct = 100;
    pipe_aw_pct = 100;
    pipe_w_pct = 100;

    // one write, its B held
    pipe_b_ready_pct = 0;
    first_txn = writes.size();
    write_queue.push_back(burst_request(0, 1));
    step(4 * timeout_cycles);
    if (timeout_events != 0) fail("timeout while the only write's B waited for the pipe");
    if (writes.size() != first_txn + 1 || !writes[first_txn].bus_b)
      fail("the write was not answered on the bus");
    pipe_b_ready_pct = 100;
    drain(2000);
    if (writes.size() == first_txn + 1) expect_write_ok(writes[first_txn]);

    // two writes, the first B held and the second never given
    pipe_b_ready_pct = 0;
    b_latency_min = 20;
    b_latency_max = 20;
    b_hang_after = 1;
    first = bus_writes.size();
    first_txn = writes.size();
    write_queue.push_back(burst_request(0, 1));
    write_queue.push_back(burst_request(1, 1));
    wait_timeout(400);
    pipe_b_ready_pct = 100;
    step(10);
    if (bus_writes.size() != first + 2 || !bus_writes[first].b_done) begin
      fail("the first write was not answered on the bus");
    end else begin
      if (last_b_cycle <= bus_writes[first+1].own_cycle)
        fail("the held B came before the second write's last beat, the test exercised nothing");
      check_write_count("write behind a held B", last_b_cycle);
    end
    if (writes.size() == first_txn + 2) expect_write_timeout(writes[first_txn+1]);
    recover_writes();
    b_latency_min = 0;
    b_latency_max = 8;
    normal_traffic(8);
    end_test();
  endtask

  // Non-posted traffic: the pipe opens a write only once the one before is answered. B latency
  // just under AXI_TIMEOUT times nothing out, and a stall of WREADY or of the B does.
  task automatic test_write_serial();
    int first;
    begin_test("write_serial", 58);
    set_timeout(60);
    pipe_serial_writes = 1;
    aw_ready_pct = 50;
    w_ready_pct = 50;
    b_latency_min = 40;
    b_latency_max = 55;
    normal_traffic(12);
    if (timeout_events != 0) fail($sformatf("%0d timeouts on a responsive target", timeout_events));
    if (max_writes_in_flight != 1)
      fail($sformatf("%0d writes in flight in non-posted traffic", max_writes_in_flight));

    // WREADY low after the second beat
    w_ready_pct = 100;
    w_stuck_after = 2;
    first = bus_writes.size();
    write_queue.push_back(burst_request(0, 3));
    wait_timeout(400);
    step(10);
    if (bus_writes.size() == first + 1) check_write_count("serial write stalled by WREADY",
                                                          bus_writes[first].own_cycle);
    else fail("the write did not reach the bus");
    recover_writes();

    // no B
    b_hang = 1;
    first = bus_writes.size();
    write_queue.push_back(burst_request(1, 3));
    wait_timeout(400);
    step(10);
    if (bus_writes.size() == first + 1) check_write_count("serial write without B",
                                                          bus_writes[first].own_cycle);
    else fail("the write did not reach the bus");
    recover_writes();
    b_latency_min = 0;
    b_latency_max = 8;
    normal_traffic(8);
    end_test();
  endtask

  // Three posted writes send every beat at once. The first two B come 30 cycles after their
  // bursts and the third never does, so it counts from the second B.
  task automatic test_write_b_restarts();
    int first;
    int first_txn;
    begin_test("write_b_restarts", 59);
    set_timeout(60);
    normal_traffic(4);
    aw_ready_pct = 100;
    w_ready_pct = 100;
    pipe_aw_pct = 100;
    pipe_w_pct = 100;
    pipe_b_ready_pct = 100;
    b_latency_min = 30;
    b_latency_max = 30;
    b_hang_after = 2;
    first = bus_writes.size();
    first_txn = writes.size();
    for (int i = 0; i < 3; i++) write_queue.push_back(burst_request(i, 3));
    wait_timeout(400);
    step(10);
    if (bus_writes.size() != first + 3 || !bus_writes[first+1].b_done) begin
      fail("the first two writes were not answered on the bus");
    end else begin
      if (last_b_cycle <= bus_writes[first+2].own_cycle + 10)
        fail("the second B came too soon after the third write's last beat");
      check_write_count("write after the B of the one before", last_b_cycle);
    end
    if (writes.size() == first_txn + 3) begin
      expect_write_ok(writes[first_txn]);
      expect_write_ok(writes[first_txn+1]);
      expect_write_timeout(writes[first_txn+2]);
    end
    recover_writes();
    b_latency_min = 0;
    b_latency_max = 8;
    normal_traffic(8);
    end_test();
  endtask

  // Two posted writes. The first waits for its B while AWREADY holds the second on the bus. The
  // target answers the first in one cycle and takes the second's address in the next, while that
  // B still sits in the response slot, and never takes a beat of the second nor answers it. The
  // second counts from its own address handshake, so it times out AXI_TIMEOUT + 1 cycles later.
  task automatic test_write_aw_after_b();
    int first;
    int first_txn;
    int events;
    int answer;
    int expected;
    begin_test("write_aw_after_b", 65);
    set_timeout(40);
    normal_traffic(4);
    aw_ready_pct = 100;
    w_ready_pct = 100;
    pipe_aw_pct = 100;
    pipe_w_pct = 100;
    pipe_b_ready_pct = 100;
    b_latency_min = 0;
    b_latency_max = 0;
    b_hang = 1;
    events = timeout_events;
    first = bus_writes.size();
    first_txn = writes.size();

    // first write sends every beat and waits for its B
    write_queue.push_back(burst_request(0, 1));
    repeat (40) begin
      step(1);
      if (bus_writes.size() > first && bus_writes[first].beats == 2) break;
    end
    if (bus_writes.size() != first + 1 || bus_writes[first].beats != 2) begin
      fail("the first write did not send its beats");
      return;
    end

    // second write held at AWREADY, its beats never taken
    aw_stuck = 1;
    w_stuck  = 1;
    write_queue.push_back(burst_request(1, 1));
    repeat (20) begin
      step(1);
      if (bus_writes.size() > first + 1) break;
    end
    if (bus_writes.size() != first + 2) begin
      fail("the second write's AWVALID did not rise");
      return;
    end
    step(5);

    // B of the first write, then the second write's address one cycle later
    answer = cycle;
    b_hang = 0;
    step(1);
    b_hang   = 1;
    aw_stuck = 0;
    step(1);
    aw_stuck = 1;
    if (timeout_events != events) fail("timeout before the first write was answered");
    if (!bus_writes[first].b_done || bus_writes[first].txn == null ||
        bus_writes[first].txn.bus_b_cycle != answer)
      fail($sformatf("the first write was not answered at cycle %0d", answer));
    if (!bus_writes[first+1].accepted || bus_writes[first+1].accept_cycle != answer + 1)
      fail($sformatf("the second write's address was not taken at cycle %0d", answer + 1));

    wait_timeout(4 * timeout_cycles);
    step(10);
    expected = answer + 1 + timeout_cycles + 1;
    $display("  B at cycle %0d, address at cycle %0d, timeout at cycle %0d, expected %0d", answer,
             answer + 1, last_timeout_cycle, expected);
    if (bus_writes[first+1].beats != 0) fail("a beat of the second write was taken");
    if (timeout_events != events + 1)
      fail($sformatf("%0d timeouts, expected 1", timeout_events - events));
    else if (last_timeout_cycle != expected)
      fail($sformatf("timeout at cycle %0d, expected %0d", last_timeout_cycle, expected));
    else if (quarantine_enter_cycle != expected + 1)
      fail($sformatf(
           "quarantine entered at cycle %0d, expected %0d", quarantine_enter_cycle, expected + 1));
    if (writes.size() == first_txn + 2) begin
      expect_write_ok(writes[first_txn]);
      expect_write_timeout(writes[first_txn+1]);
    end else begin
      fail("the writes were not both accepted");
    end
    recover_writes();
    b_latency_min = 0;
    b_latency_max = 8;
    normal_traffic(8);
    end_test();
  endtask

  // The target answers the first of two posted writes after its second beat, ahead of its WLAST,
  // and takes one beat every 40 cycles. The answered write's last two beats and then the second
  // write's own beats restart the count, so nothing times out.
  task automatic test_early_b_drift();
    int first;
    int first_txn;
    begin_test("early_b_drift", 63);
    set_timeout(60);
    normal_traffic(4);
    aw_ready_pct = 100;
    pipe_aw_pct = 100;
    pipe_w_pct = 100;
    pipe_b_ready_pct = 100;
    w_ready_every = 40;
    first = bus_writes.size();
    first_txn = writes.size();
    early_b_write = first;
    early_b_beats = 2;
    write_queue.push_back(burst_request(0, 3));
    write_queue.push_back(burst_request(1, 7));
    drain(2000);
    if (timeout_events != 0)
      fail($sformatf("%0d timeouts while the target took a beat every 40 cycles", timeout_events));
    if (bus_writes.size() != first + 2 || !bus_writes[first+1].b_done) begin
      fail("the two writes were not answered on the bus");
    end else begin
      if (bus_writes[first].b_beats != 2)
        fail($sformatf("first write answered after %0d beats, expected 2", bus_writes[first].b_beats));
      if (bus_writes[first+1].b_beats != 8)
        fail($sformatf("second write answered after %0d beats, expected 8",
                       bus_writes[first+1].b_beats));
    end
    if (writes.size() == first_txn + 2) begin
      $display("  B of the first write at cycle %0d, of the second at cycle %0d",
               writes[first_txn].bus_b_cycle, writes[first_txn+1].bus_b_cycle);
      if (bus_writes.size() == first + 2 &&
          writes[first_txn+1].bus_b_cycle - bus_writes[first].own_cycle <= timeout_cycles)
        fail("second write answered within AXI_TIMEOUT of the first WLAST, the test exercised nothing");
      expect_write_ok(writes[first_txn]);
      expect_write_ok(writes[first_txn+1]);
    end
    early_b_write = -1;
    w_ready_every = 0;
    normal_traffic(8);
    end_test();
  endtask

  // The target takes three beats of an 8-beat write, answers it ahead of its WLAST and then holds
  // WREADY low. The owed beats keep the count running from the B.
  task automatic test_early_b_stall();
    int first;
    int first_txn;
    begin_test("early_b_stall", 64);
    set_timeout(60);
    normal_traffic(4);
    aw_ready_pct = 100;
    w_ready_pct = 100;
    pipe_aw_pct = 100;
    pipe_w_pct = 100;
    w_stuck_after = 3;
    first = bus_writes.size();
    first_txn = writes.size();
    early_b_write = first;
    early_b_beats = 3;
    write_queue.push_back(burst_request(0, 7));
    wait_timeout(400);
    step(10);
    if (bus_writes.size() != first + 1 || !bus_writes[first].b_done) begin
      fail("the write was not answered on the bus");
    end else begin
      if (bus_writes[first].b_beats != 3)
        fail($sformatf("write answered after %0d beats, expected 3", bus_writes[first].b_beats));
      check_write_count("write answered ahead of its WLAST", last_b_cycle);
    end
    if (writes.size() == first_txn + 1) expect_write_timeout(writes[first_txn]);
    if (!w_pending) fail("WVALID of the fourth beat not held after the timeout");
    recover_writes();
    if (bus_writes.size() == first + 1 && bus_writes[first].beats != 8)
      fail($sformatf("answered burst completed with %0d beats, expected 8", bus_writes[first].beats));
    normal_traffic(8);
    end_test();
  endtask

  // the target takes AW and some beats of a burst and then holds WREADY low, until the
  // response timeout or a watchdog abort ends the transaction
  task automatic test_wready_stuck(string name, int seed, int len, int taken, bit abort);
    bus_write burst;
    begin_test(name, seed);
    set_timeout(abort ? 5000 : 64);
    normal_traffic(4);
    w_ready_pct = 100;
    aw_ready_pct = 100;
    pipe_w_pct = 100;
    w_stuck_after = taken;
    write_queue.push_back(make_request(4'h2, len, 4));
    if (abort) begin
      step(40);
      abort_request = 1;
      step(30);
    end else begin
      wait_timeout(400);
      step(10);
      check_timeout_delay("write", last_write_gap);
    end
    if (writes.size() > 0) expect_write_timeout(writes[writes.size()-1]);
    if (!o_quarantine) fail("no quarantine after the write was abandoned");
    if (!w_pending) fail($sformatf("WVALID of beat %0d not held after the write was abandoned",
                                   taken + 1));
    quarantine_requests();
    step(100);
    w_stuck = 0;
    w_stuck_after = -1;
    wait_quarantine_exit(60);
    if (bus_writes.size() > 0) begin
      burst = bus_writes[bus_writes.size()-1];
      if (burst.beats != len + 1)
        fail($sformatf("stuck burst completed with %0d beats, expected %0d", burst.beats,
                       len + 1));
    end
    normal_traffic(8);
    end_test();
  endtask

  // an abort after an error response leaves the beats owed for taken bursts with their data:
  // the target holds WREADY low inside the first burst while two more are taken
  task automatic test_abort_keep_data();
    bus_write burst;
    begin_test("abort_keep_data", 73);
    set_timeout(5000);
    normal_traffic(4);
    w_ready_pct = 100;
    aw_ready_pct = 100;
    pipe_w_pct = 100;
    w_stuck_after = 3;
    repeat (3) write_queue.push_back(make_request(4'h2, 7, 4));
    step(40);
    abort_fill = 0;
    abort_request = 1;
    step(30);
    abort_fill = 1;
    if (!o_quarantine) fail("no quarantine after the writes were abandoned");
    quarantine_requests();
    step(100);
    w_stuck = 0;
    w_stuck_after = -1;
    wait_quarantine_exit(100);
    for (int i = 0; i < bus_writes.size(); i++) begin
      burst = bus_writes[i];
      if (burst.beats != int'(burst.request.len) + 1)
        fail($sformatf("burst %0d completed with %0d beats, expected %0d", i, burst.beats,
                       burst.request.len + 1));
    end
    normal_traffic(8);
    end_test();
  endtask

  task automatic test_ready_stuck(bit write);
    begin_test(write ? "awready_stuck" : "arready_stuck", write ? 62 : 61);
    set_timeout(64);
    normal_traffic(4);
    if (write) begin
      aw_stuck = 1;
      write_queue.push_back(make_request(4'h2, 1, 4));
    end else begin
      ar_stuck = 1;
      read_queue.push_back(make_request(4'h2, 1, 4));
    end
    wait_timeout(400);
    step(10);
    if (write) begin
      check_timeout_delay("write", last_write_gap);
      if (writes.size() > 0) expect_write_timeout(writes[writes.size()-1]);
      if (aw_pending == null) fail("AWVALID not held after the timeout");
    end else begin
      check_timeout_delay("read", last_read_gap);
      if (reads.size() > 0) expect_read_timeout(reads[reads.size()-1]);
      if (ar_pending == null) fail("ARVALID not held after the timeout");
    end
    if (!o_quarantine) fail("no quarantine after the timeout");
    quarantine_requests();
    step(100);
    ar_stuck = 0;
    aw_stuck = 0;
    wait_quarantine_exit(60);
    normal_traffic(8);
    end_test();
  endtask

  task automatic test_abort();
    int first_read;
    int first_write;
    begin_test("abort", 71);
    set_timeout(5000);

    // nothing open
    abort_request = 1;
    step(10);
    if (o_quarantine) fail("abort with nothing open entered quarantine");
    normal_traffic(4);

    // reads and writes waiting on a slow target
    r_latency_min = 300;
    r_latency_max = 300;
    b_latency_min = 300;
    b_latency_max = 300;
    pipe_r_ready_pct = 100;
    pipe_b_ready_pct = 100;
    first_read = reads.size();
    first_write = writes.size();
    repeat (3) begin
      read_queue.push_back(make_request(4'h2, 3, 4));
      write_queue.push_back(make_request(4'h2, 3, 4));
    end
    step(60);
    if (max_reads_in_flight < 3 || max_writes_in_flight < 3)
      fail("requests did not reach the bus before the abort");
    abort_request = 1;
    step(30);
    for (int i = first_read; i < reads.size(); i++) expect_read_timeout(reads[i]);
    for (int i = first_write; i < writes.size(); i++) expect_write_timeout(writes[i]);
    if (!o_quarantine) fail("no quarantine after an abort with transactions open");
    quarantine_requests();
    wait_quarantine_exit(600);
    r_latency_min = 0;
    r_latency_max = 8;
    b_latency_min = 0;
    b_latency_max = 8;
    normal_traffic(8);
    end_test();
  endtask

  task automatic test_hang_until_reset();
    begin_test("hang_until_reset", 81);
    set_timeout(64);
    normal_traffic(4);
    r_hang = 1;
    read_queue.push_back(make_request(4'h2, 0, 4));
    wait_timeout(400);
    step(10 * timeout_cycles);
    if (!o_quarantine) fail("quarantine ended although the target never answered");
    quarantine_requests();

    // reset with the target, a request waiting through reset
    pipe_ar_pct  = 100;
    reset_active = 1;
    step(1);
    pipe_ar_valid = 0;
    pipe_aw_valid = 0;
    read_queue.push_back(make_request(4'h1, 2, 4));
    step(3);
    r_hang = 0;
    reset_active = 0;
    step(1);
    step(40);
    if (reads.size() == 0) fail("request presented in the first cycle after reset not accepted");
    else
      $display(
          "  request waiting at reset release accepted %0d cycles after release",
          reads[0].accept_cycle - reset_release_cycle
      );
    if (o_quarantine) fail("quarantine survived reset");
    normal_traffic(8);
    end_test();
  endtask

  task automatic test_reset_traffic(int seed);
    begin_test("reset_under_traffic", seed);
    r_latency_max = 30;
    b_latency_max = 30;
    for (int episode = 0; episode < 12; episode++) begin
      r_latency_max = episode % 4 == 1 ? 200 : 30;
      b_latency_max = episode % 4 == 1 ? 200 : 30;
      ar_ready_pct = episode % 2 == 0 ? 100 : 60;
      aw_ready_pct = ar_ready_pct;
      w_ready_pct = ar_ready_pct;
      pipe_ar_pct = 90;
      pipe_aw_pct = 90;
      pipe_w_pct = 90;
      repeat (60) begin
        read_queue.push_back(random_request(20));
        write_queue.push_back(random_request(20));
      end
      step(random_range(20, 200));
      if (bus_reads.size() == 0 && bus_writes.size() == 0) fail("no traffic before the reset");

      // every third reset meets requests held on every channel
      if (episode % 3 == 2) begin
        ar_stuck = 1;
        aw_stuck = 1;
        w_stuck  = 1;
        step(6);
      end

      // the pipe is reset too and offers one read and one write in the first cycle after reset
      reset_active = 1;
      step(1);
      ar_stuck = 0;
      aw_stuck = 0;
      w_stuck  = 0;
      read_queue.delete();
      write_queue.delete();
      pipe_ar_valid = 0;
      pipe_aw_valid = 0;
      pipe_ar_pct = 100;
      pipe_aw_pct = 100;
      pipe_w_pct = 100;
      read_queue.push_back(make_request(4'h1, 3, 4));
      write_queue.push_back(make_request(4'h1, 3, 4));
      step(random_range(1, 3));
      reset_active = 0;
      step(1);
      drain(5000);
      if (reads.size() != 1 || writes.size() != 1)
        fail($sformatf(
             "%0d reads and %0d writes after reset, expected one of each",
             reads.size(),
             writes.size()
             ));
    end
    $display("  %0d of 12 resets met an asserted bus valid", resets_with_valid);
    if (resets_with_valid < 3) fail("fewer than 3 resets met an asserted bus valid");
    pipe_ar_pct = 80;
    pipe_aw_pct = 80;
    pipe_w_pct  = 80;
    normal_traffic(60);
    end_test();
  endtask

  // quarantine ends on the bus even while the pipe still owes data of a failed write
  task automatic test_exit_with_owed_data();
    int quarantined;
    begin_test("quarantine_exit_owed_w", 91);
    set_timeout(64);
    pipe_b_ready_pct = 100;
    normal_traffic(4);
    b_hang = 1;
    write_queue.push_back(make_request(4'h2, 0, 4));
    wait_timeout(400);
    step(5);
    pipe_w_hold = 1;
    quarantined = writes.size();
    write_queue.push_back(make_request(4'h2, 3, 4));
    step(20);
    if (writes.size() != quarantined + 1) fail("write in quarantine not accepted");
    b_hang = 0;
    step(20);
    if (o_quarantine) fail("quarantine held after the last abandoned response");
    step(30);
    pipe_w_hold = 0;
    write_queue.push_back(make_request(4'h3, 1, 4));
    read_queue.push_back(make_request(4'h3, 1, 4));
    drain(2000);
    if (writes.size() == quarantined + 2) expect_write_timeout(writes[quarantined]);
    normal_traffic(8);
    end_test();
  endtask

  // cycle of the handshake or valid rising that starts a case's count, or of the tested
  // handshake, and -1 while it has not happened
  function automatic int tie_cycle(string kind, bit tested, int read_index, int write_index,
                                   int bus_read_index, int bus_write_index);
    bus_read address_read;
    bus_write address_write;
    read_txn read;
    write_txn write;
    address_read = bus_reads.size() > bus_read_index ? bus_reads[bus_read_index] : null;
    address_write = bus_writes.size() > bus_write_index ? bus_writes[bus_write_index] : null;
    read = reads.size() > read_index ? reads[read_index] : null;
    write = writes.size() > write_index ? writes[write_index] : null;
    case (kind)
      "ar": begin
        if (address_read == null) return -1;
        if (!tested) return address_read.valid_cycle;
        return address_read.accepted ? address_read.accept_cycle : -1;
      end
      "aw": begin
        if (address_write == null) return -1;
        if (!tested) return address_write.valid_cycle;
        return address_write.accepted ? address_write.accept_cycle : -1;
      end
      "r_beat": begin
        if (!tested) return address_read != null && address_read.accepted ?
            address_read.accept_cycle : -1;
        return read != null && read.bus_cycle.size() > 0 ? read.bus_cycle[0] : -1;
      end
      "r_last": begin
        int beat;
        beat = tested ? 1 : 0;
        if (read == null || read.bus_cycle.size() <= beat) return -1;
        return read.bus_cycle[beat];
      end
      "w_beat": begin
        if (address_write == null || !address_write.accepted) return -1;
        return address_write.beats > int'(tested) ? address_write.own_cycle : -1;
      end
      "b": begin
        if (!tested) return address_write != null && address_write.accepted &&
            address_write.beats == int'(address_write.request.len) + 1 ?
            address_write.own_cycle : -1;
        return write != null && write.bus_b ? write.bus_b_cycle : -1;
      end
      default: return -1;
    endcase
  endfunction

  // One two-beat transaction whose tested channel is held until the cycle in which its count
  // reaches AXI_TIMEOUT (late) or the cycle before. A response case sets AXI_TIMEOUT once the
  // count has started and puts it back to 1000 after the tested handshake, so only the tested
  // gap is timed.
  task automatic tie_case(string kind, int limit, bit late);
    string what;
    bit address;
    bit read_case;
    int read_index;
    int write_index;
    int bus_read_index;
    int bus_write_index;
    int events;
    int start;
    int target;
    int taken;

    what = $sformatf("%0s %0s at AXI_TIMEOUT %0d", kind,
                     late ? "in the count-out cycle" : "one cycle before it", limit);
    address = kind == "ar" || kind == "aw";
    read_case = kind == "ar" || kind == "r_beat" || kind == "r_last";
    read_index = reads.size();
    write_index = writes.size();
    bus_read_index = bus_reads.size();
    bus_write_index = bus_writes.size();
    events = timeout_events;
    set_timeout(address ? limit : 1000);

    // the count of an address starts at its valid rising, so a zero gap needs no hold
    case (kind)
      "ar": ar_stuck = limit - 1 + int'(late) > 0;
      "aw": begin
        aw_stuck = limit - 1 + int'(late) > 0;
        w_stuck  = aw_stuck;
      end
      "r_beat": r_hang = 1;
      "r_last": r_hang_after = 1;
      "w_beat": w_stuck_after = 1;
      "b": b_hang = 1;
      default: fail($sformatf("unknown case %0s", kind));
    endcase
    if (read_case) read_queue.push_back(burst_request(0, 1));
    else write_queue.push_back(burst_request(0, 1));

    start = -1;
    repeat (100) begin
      step(1);
      start = tie_cycle(kind, 0, read_index, write_index, bus_read_index, bus_write_index);
      if (start >= 0) break;
    end
    if (start < 0) begin
      fail($sformatf("%0s: the count never started", what));
      return;
    end
    if (!address) set_timeout(limit);
    target = address ? start + limit - 1 + int'(late) : start + limit + int'(late);
    if (cycle > target && (!address || limit - 1 + int'(late) > 0))
      fail($sformatf("%0s: count started at cycle %0d, too late to hold", what, start));
    while (cycle < target) step(1);

    // release at the target cycle
    ar_stuck = 0;
    aw_stuck = 0;
    w_stuck = 0;
    w_stuck_after = -1;
    r_hang = 0;
    r_hang_after = -1;
    b_hang = 0;

    taken = -1;
    repeat (10) begin
      step(1);
      taken = tie_cycle(kind, 1, read_index, write_index, bus_read_index, bus_write_index);
      if (taken >= 0) break;
    end
    set_timeout(1000);
    $display("  %0s: count from cycle %0d, handshake at cycle %0d", what, start, taken);
    if (taken != target)
      fail($sformatf("%0s: handshake at cycle %0d, expected %0d", what, taken, target));

    drain(2000);
    if (late) begin
      if (timeout_events != events + 1)
        fail($sformatf("%0s: %0d timeouts, expected 1", what, timeout_events - events));
      else if (last_timeout_cycle != target)
        fail($sformatf("%0s: timeout at cycle %0d, expected %0d", what, last_timeout_cycle,
                       target));
      else if (quarantine_enter_cycle != target + 1)
        fail($sformatf("%0s: quarantine entered at cycle %0d, expected %0d", what,
                       quarantine_enter_cycle, target + 1));
    end else if (timeout_events != events) begin
      fail($sformatf("%0s: %0d timeouts, expected none", what, timeout_events - events));
    end
    if (read_case && reads.size() == read_index + 1) begin
      if (late) expect_read_timeout(reads[read_index]);
      else if (!reads[read_index].done || reads[read_index].timed_out)
        fail($sformatf("%0s: read not completed", what));
    end else if (!read_case && writes.size() == write_index + 1) begin
      if (late) expect_write_timeout(writes[write_index]);
      else expect_write_ok(writes[write_index]);
    end else begin
      fail($sformatf("%0s: the request was not accepted", what));
    end
  endtask

  task automatic test_timeout_tie();
    string kinds[] = '{"r_beat", "r_last", "b", "ar", "aw", "w_beat"};
    int limits[] = '{64, 1};
    begin_test("timeout_tie", 93);
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    r_gap_pct = 0;
    r_latency_max = 0;
    b_latency_max = 0;
    pipe_ar_pct = 100;
    pipe_aw_pct = 100;
    pipe_w_pct = 100;
    pipe_r_ready_pct = 100;
    pipe_b_ready_pct = 100;
    foreach (limits[i])
    foreach (kinds[k]) begin
      tie_case(kinds[k], limits[i], 0);
      tie_case(kinds[k], limits[i], 1);
    end
    set_timeout(200);
    normal_traffic(8);
    end_test();
  endtask

  task automatic test_random_hang(int seed);
    int kind;
    begin_test("random_hang", seed);
    set_timeout(150);
    r_latency_max = 10;
    b_latency_max = 10;
    for (int round = 0; round < 12; round++) begin
      repeat (40) begin
        if (chance(50)) read_queue.push_back(random_request(20));
        else write_queue.push_back(random_request(20));
      end
      step(random_range(50, 300));
      kind = random_below(7);
      case (kind)
        0: r_hang = 1;
        1: b_hang = 1;
        2: ar_stuck = 1;
        3: aw_stuck = 1;
        4: w_stuck_after = random_range(1, 3);
        5: r_hang_after = random_range(1, 3);
        default: abort_request = 1;
      endcase
      step(random_range(timeout_cycles, 3 * timeout_cycles));
      r_hang = 0;
      b_hang = 0;
      ar_stuck = 0;
      aw_stuck = 0;
      w_stuck = 0;
      w_stuck_after = -1;
      r_hang_after = -1;
    end
    drain(100000);
    $display("  %0d reads, %0d writes, %0d timeouts", reads.size(), writes.size(), timeout_events);
    if (timeout_events == 0) fail("no timeout happened, the test exercised nothing");
    normal_traffic(20);
    end_test();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", only_test)) only_test = "";
    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("inject=%d", inject)) inject = 0;
    if (!$value$plusargs("reset_seeds=%d", reset_seeds)) reset_seeds = 27;
    cycle = 0;
    tests_passed = 0;
    tests_failed = 0;
    reset_active = 1;
    abort_request = 0;
    defaults();
    clear_state();

    if (wanted("basic")) test_basic();
    if (wanted("random")) for (int seed = 1; seed <= 3; seed++) test_random(seed);
    if (wanted("error_responses")) test_errors_mapping();
    if (wanted("coincident_errors")) test_coincident_errors();
    if (wanted("eight_in_flight")) test_in_flight();
    if (wanted("read_timeout")) test_read_timeout(0);
    if (wanted("read_timeout_behind")) test_read_timeout_behind();
    if (wanted("read_timeout_mid_burst")) test_read_timeout(1);
    if (wanted("write_timeout_b")) test_write_b_timeout();
    if (wanted("write_timeout_posted")) test_write_timeout_posted();
    if (wanted("write_awready_held")) test_write_awready_held();
    if (wanted("write_wready_behind")) test_write_wready_behind();
    if (wanted("write_b_held")) test_write_b_held();
    if (wanted("write_serial")) test_write_serial();
    if (wanted("write_b_restarts")) test_write_b_restarts();
    if (wanted("write_aw_after_b")) test_write_aw_after_b();
    if (wanted("early_b_drift")) test_early_b_drift();
    if (wanted("early_b_stall")) test_early_b_stall();
    if (wanted("write_stuck_wready")) test_wready_stuck("write_stuck_wready", 52, 3, 2, 0);
    if (wanted("write_stuck_wready_long"))
      test_wready_stuck("write_stuck_wready_long", 53, 7, 3, 0);
    if (wanted("abort_long_write")) test_wready_stuck("abort_long_write", 72, 7, 5, 1);
    if (wanted("arready_stuck")) test_ready_stuck(0);
    if (wanted("awready_stuck")) test_ready_stuck(1);
    if (wanted("abort")) test_abort();
    if (wanted("abort_keep_data")) test_abort_keep_data();
    if (wanted("hang_until_reset")) test_hang_until_reset();
    if (wanted("reset_under_traffic"))
      for (int seed = 1; seed <= reset_seeds; seed++) test_reset_traffic(seed);
    if (wanted("quarantine_exit_owed_w")) test_exit_with_owed_data();
    if (wanted("timeout_tie")) test_timeout_tie();
    if (wanted("random_hang")) for (int seed = 1; seed <= 3; seed++) test_random_hang(seed);

    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_passed + tests_failed == 0) begin
      $display("no test named %0s", only_test);
      $fatal(1);
    end
    if (tests_failed != 0) $fatal(1);
    $finish;
  end

endmodule
