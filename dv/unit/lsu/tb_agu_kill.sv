module tb_agu_kill;
  import aly_pkg::*;
  import aly_agu_pkg::*;

  localparam logic [PA_WIDTH-1:0] TCM_BASE = 40'h00_1000_0000;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  logic                                          op_valid;
  eg_op_t                                        op;
  logic                                          op_ready;
  logic       [VRF_RD_PORTS-1:0][      EG_W-1:0] rd_data;
  logic       [ PMP_REGIONS-1:0][           7:0] pmp_cfg;
  logic       [ PMP_REGIONS-1:0][PMP_ADDR_W-1:0] pmp_addr;
  agu_beat_t                                     beat;
  agu_check_t                                    check;
  logic                                          take;
  logic                                          accept;
  logic                                          kill;
  logic       [       TAG_W-1:0]                 kill_tag;
  logic                                          oldest_valid;
  logic       [       TAG_W-1:0]                 oldest_tag;
  logic                                          flush;
  logic                                          idle;

  assign pmp_cfg  = '0;
  assign pmp_addr = '0;
  assign rd_data  = '0;

  aly_agu #(
      .TCM_BASE(TCM_BASE)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_flush       (flush),
      .i_op_valid    (op_valid),
      .i_op          (op),
      .o_op_ready    (op_ready),
      .i_rd_data     (rd_data),
      .i_pmp_cfg     (pmp_cfg),
      .i_pmp_addr    (pmp_addr),
      .i_priv        (2'd3),
      .o_beat        (beat),
      .o_check       (check),
      .o_take        (take),
      .i_accept      (accept),
      .i_kill        (kill),
      .i_kill_tag    (kill_tag),
      .i_oldest_valid(oldest_valid),
      .i_oldest_tag  (oldest_tag),
      .o_idle        (idle)
  );

  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned cycle = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors < 20) $display("ERROR @%0d: %s", cycle, msg);
  endfunction

  // window side: ops go out in order, each held until the AGU takes it
  eg_op_t issue_queue[$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n || flush) begin
      op_valid <= 1'b0;
    end else begin
      if (op_valid && op_ready) void'(issue_queue.pop_front());
      op_valid <= issue_queue.size() != 0;
      if (issue_queue.size() != 0) op <= issue_queue[0];
    end
  end

  // beats taken by the load-store unit, by tag
  int unsigned     taken     [WINDOW];
  longint unsigned taken_addr[WINDOW];

  always @(posedge clk) begin
    if (rst_n && take && accept) begin
      taken[beat.tag]++;
      for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
        if (beat.slot[k].valid) taken_addr[beat.tag] = beat.slot[k].addr;
      end
    end
  end

  // unit-stride SEW 64 load of the given chunks, every element active
  function automatic void send(int unsigned tag, longint unsigned base, int unsigned chunks);
    for (int unsigned c = 0; c < chunks; c++) begin
      eg_op_t o;
      o             = '0;
      o.tag         = TAG_W'(tag);
      o.idx         = OPI_W'(c);
      o.first       = c == 0;
      o.last        = c == chunks - 1;
      o.unit        = U_LD;
      o.sew         = SEW64;
      o.vm          = 1'b1;
      o.scalar      = base;
      o.wr          = 1'b1;
      o.vl          = VL_W'(4 * chunks);
      o.mem_mode    = MM_UNIT;
      o.mem_eew     = SEW64;
      o.idx_eew     = SEW64;
      o.elem_en     = 32'hf;
      o.dst.eg      = EG_IDX_W'(32 + c);
      o.dst.mode    = WM_FULL;
      o.dst.eg_done = 1'b1;
      issue_queue.push_back(o);
    end
  endfunction

  task automatic wait_sent();
    while (issue_queue.size() != 0) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  task automatic pulse_kill(int unsigned tag);
    #1 kill = 1'b1;
    kill_tag = TAG_W'(tag);
    @(posedge clk);
    #1 kill = 1'b0;
  endtask

  task automatic set_oldest(bit valid, int unsigned tag);
    #1 oldest_valid = valid;
    oldest_tag = TAG_W'(tag);
  endtask

  task automatic drain();
    int unsigned waited;
    #1 accept = 1'b1;
    waited = 0;
    while ((!idle || issue_queue.size() != 0) && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 200) fail("the address generator never went idle");
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  function automatic void clear_counts();
    for (int unsigned t = 0; t < WINDOW; t++) begin
      taken[t]      = 0;
      taken_addr[t] = 0;
    end
  endfunction

  function automatic void expect_taken(string name, int unsigned tag, int unsigned beats,
                                       longint unsigned last_addr);
    checks++;
    if (taken[tag] != beats) begin
      fail($sformatf("%s: %0d beats of tag %0d taken, expected %0d", name, taken[tag], tag, beats));
    end else if (beats != 0 && taken_addr[tag] != last_addr) begin
      fail($sformatf(
           "%s: last beat of tag %0d at %h, expected %h", name, tag, taken_addr[tag], last_addr));
    end
  endfunction

  // kill after the last op has left stage 1, retire without a flush, then the same tag again
  task automatic test_kill_after_last_op();
    clear_counts();
    set_oldest(1'b1, 3);
    #1 accept = 1'b0;
    send(3, TCM_BASE + 64'h100, 2);
    wait_sent();
    repeat (4) @(posedge clk);
    if (u_dut.u_opq.o_avail) fail("kill after the last op: an op is still in stage 1");
    pulse_kill(3);
    drain();
    expect_taken("kill after the last op", 3, 0, 0);
    set_oldest(1'b0, 0);
    repeat (2) @(posedge clk);
    set_oldest(1'b1, 3);
    send(3, TCM_BASE + 64'h400, 1);
    drain();
    expect_taken("same tag after a kill", 3, 1, TCM_BASE + 64'h418);
  endtask

  // kill while ops of the instruction are queued and more are still to come, a retire while the
  // killed ops still wait, then another tag and the killed tag again
  task automatic test_kill_queued();
    clear_counts();
    set_oldest(1'b1, 5);
    #1 accept = 1'b0;
    send(5, TCM_BASE + 64'h800, 8);
    while (issue_queue.size() > 2) @(posedge clk);
    pulse_kill(5);
    wait_sent();
    set_oldest(1'b1, 6);
    if (!u_dut.u_opq.o_avail) fail("queued kill: no killed op left to drain after the retire");
    repeat (2) @(posedge clk);
    send(6, TCM_BASE + 64'h1000, 2);
    send(7, TCM_BASE + 64'h1800, 1);
    drain();
    expect_taken("queued ops of a killed instruction", 5, 0, 0);
    expect_taken("instruction behind a kill", 6, 2, TCM_BASE + 64'h1038);
    expect_taken("second instruction behind a kill", 7, 1, TCM_BASE + 64'h1818);
    set_oldest(1'b1, 5);
    send(5, TCM_BASE + 64'h2000, 1);
    drain();
    expect_taken("killed tag after its retire", 5, 1, TCM_BASE + 64'h2018);
  endtask

  // kill in the cycle the first op is captured, with the rest of the instruction issued after it
  task automatic test_kill_at_capture();
    eg_op_t later[$];
    clear_counts();
    set_oldest(1'b1, 9);
    #1 accept = 1'b1;
    send(9, TCM_BASE + 64'h3000, 3);
    later = issue_queue[1:2];
    issue_queue = issue_queue[0:0];
    do begin
      @(posedge clk);
      #1;
    end while (!u_dut.op_valid_r);
    kill     = 1'b1;
    kill_tag = TAG_W'(9);
    @(posedge clk);
    #1 kill = 1'b0;
    foreach (later[k]) issue_queue.push_back(later[k]);
    wait_sent();
    set_oldest(1'b0, 0);
    repeat (3) @(posedge clk);
    set_oldest(1'b1, 9);
    send(9, TCM_BASE + 64'h3800, 2);
    drain();
    expect_taken("kill at capture", 9, 2, TCM_BASE + 64'h3838);
  endtask

  // killed ops queued between two live instructions, stalled until the one behind them is
  // queued too, so the queue advances from a live op onto a killed one and back
  task automatic test_kill_between();
    clear_counts();
    set_oldest(1'b1, 5);
    #1 accept = 1'b0;
    send(10, TCM_BASE + 64'h4800, 3);
    send(5, TCM_BASE + 64'h5000, 2);
    wait_sent();
    repeat (2) @(posedge clk);
    pulse_kill(5);
    set_oldest(1'b1, 6);
    send(6, TCM_BASE + 64'h5800, 2);
    wait_sent();
    repeat (2) @(posedge clk);
    if (u_dut.u_opq.o_used < 5) fail("kill between: the killed ops did not wait in the queue");
    drain();
    expect_taken("live ops ahead of a kill", 10, 3, TCM_BASE + 64'h4858);
    expect_taken("killed ops between live ones", 5, 0, 0);
    expect_taken("live ops behind a kill", 6, 2, TCM_BASE + 64'h5838);
  endtask

  // every tag with a kill after its last op, each tag reused at once
  task automatic test_every_tag();
    for (int unsigned t = 0; t < WINDOW; t++) begin
      clear_counts();
      set_oldest(1'b1, t);
      #1 accept = 1'b0;
      send(t, TCM_BASE + 64'h4000 + 64'h100 * t, 1 + t % 3);
      wait_sent();
      repeat (3) @(posedge clk);
      pulse_kill(t);
      drain();
      set_oldest(1'b1, (t + 1) % WINDOW);
      @(posedge clk);
      set_oldest(1'b1, t);
      send(t, TCM_BASE + 64'h8000 + 64'h100 * t, 1);
      drain();
      expect_taken($sformatf("tag %0d reused after a kill", t), t, 1,
                   TCM_BASE + 64'h8018 + 64'h100 * t);
    end
  endtask

  initial begin
    rst_n        = 1'b0;
    flush        = 1'b0;
    kill         = 1'b0;
    kill_tag     = '0;
    accept       = 1'b1;
    oldest_valid = 1'b0;
    oldest_tag   = '0;
    op_valid     = 1'b0;
    op           = '0;
    reset_dut();
    test_kill_after_last_op();
    test_kill_queued();
    test_kill_at_capture();
    test_kill_between();
    test_every_tag();
    $display("tb_agu_kill: %0d checks, %0d errors: %s", checks, errors,
             errors == 0 ? "PASS" : "FAIL");
    if (errors != 0) $fatal(1, "tb_agu_kill failed");
    $finish;
  end

  initial begin
    #2000000;
    $display("tb_agu_kill: global timeout");
    $fatal(1, "tb_agu_kill timed out");
  end

endmodule
