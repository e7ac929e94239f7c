  // back-to-back unit-stride loads, included by tb_lsu

  localparam int unsigned STREAM_LOADS = 4;
  localparam int unsigned STREAM_EGS = 16;
  localparam int unsigned STREAM_BYTES = STREAM_EGS * EG_W / 8;
  localparam longint unsigned STREAM_BASE = TCM_BASE + 16384;
  localparam int unsigned STREAM_SLACK = 1;

  // bank requests of the loads under test, by load
  bit              stream_on = 1'b0;
  longint unsigned stream_first_req[STREAM_LOADS];
  longint unsigned stream_final_req[STREAM_LOADS];
  int unsigned     stream_words[STREAM_LOADS];

  always @(posedge clk) begin
    if (rst_n && stream_on) begin
      for (int b = 0; b < TCM_BANKS; b++) begin
        if (tcm_req[b].valid && tcm_ready[b] && !tcm_req[b].we) begin
          longint unsigned addr;
          addr = TCM_BASE + longint'(tcm_req[b].addr) * 64 + b * 8;
          if (addr >= STREAM_BASE && addr < STREAM_BASE + STREAM_LOADS * STREAM_BYTES) begin
            int unsigned n;
            n = int'((addr - STREAM_BASE) / STREAM_BYTES);
            if (stream_words[n] == 0) stream_first_req[n] = cycle;
            stream_final_req[n] = cycle;
            stream_words[n]++;
          end
        end
      end
    end
  end

  // every 16-EG load must follow the previous one with no bank request cycle lost, and finish
  // 16 cycles after it
  task automatic test_stream();
    insn_c           loads[STREAM_LOADS];
    longint unsigned span;
    longint unsigned done_span;
    tcm_ready_pct = 100;
    gnt_pct       = 100;
    issue_pct     = 100;
    for (int unsigned n = 0; n < STREAM_LOADS; n++) begin
      insn_c x;
      x       = new_insn(1'b0, MM_UNIT, 3);
      x.vl    = STREAM_EGS * EG_W / 64;
      x.dregs = 8;
      x.base  = STREAM_BASE + n * STREAM_BYTES;
      x.vd    = n % 2 ? 24 : 16;
      stream_words[n] = 0;
      loads[n] = x;
      batch.push_back(x);
    end
    stream_on = 1'b1;
    run_batch("stream");
    stream_on = 1'b0;
    for (int unsigned n = 0; n < STREAM_LOADS; n++) begin
      checks++;
      if (stream_words[n] != STREAM_BYTES / 8) begin
        fail($sformatf("stream: load %0d sent %0d bank reads, expected %0d", n, stream_words[n],
                       STREAM_BYTES / 8));
      end
    end
    span = stream_final_req[STREAM_LOADS-1] - stream_first_req[0] + 1;
    $display("stream: %0d unit-stride loads of %0d EGs, bank reads over %0d cycles, %0d per load",
             STREAM_LOADS, STREAM_EGS, span,
             (stream_final_req[STREAM_LOADS-1] - stream_final_req[0]) / (STREAM_LOADS - 1));
    checks++;
    if (span > STREAM_LOADS * STREAM_EGS + STREAM_SLACK) begin
      fail($sformatf("stream: bank reads took %0d cycles, at most %0d allowed", span,
                     STREAM_LOADS * STREAM_EGS + STREAM_SLACK));
    end
    done_span = loads[STREAM_LOADS-1].done_cycle - loads[0].done_cycle;
    $display("stream: completions %0d cycles apart per load",
             done_span / (STREAM_LOADS - 1));
    checks++;
    if (done_span > (STREAM_LOADS - 1) * STREAM_EGS + STREAM_SLACK) begin
      fail($sformatf("stream: completions took %0d cycles, at most %0d allowed", done_span,
                     (STREAM_LOADS - 1) * STREAM_EGS + STREAM_SLACK));
    end
    tcm_ready_pct = 80;
    gnt_pct       = 60;
    issue_pct     = 80;
  endtask
