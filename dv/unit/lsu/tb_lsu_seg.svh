  // segment, per-field PMP and sparse-mask cases, included by tb_lsu

  // TCM requests per word while counting is on; a store word enters its bank queue once and
  // costs the bank a read when partial and a write, fewer when later words merge into it
  int unsigned word_reqs[TCM_SIZE/8];
  int unsigned word_pushes[TCM_SIZE/8];
  bit          count_reqs = 1'b0;

  always @(posedge clk) begin
    if (rst_n && count_reqs) begin
      for (int b = 0; b < TCM_BANKS; b++) begin
        if (tcm_req[b].valid && tcm_ready[b]) begin
          word_reqs[longint'(tcm_req[b].addr)*8+b]++;
        end
      end
      if (u_dut.u_ldu.u_queue.i_push_go && !flush) begin
        for (int k = 0; k < aly_agu_pkg::AGU_SLOTS; k++) begin
          aly_agu_pkg::bank_push_t p;
          p = u_dut.u_ldu.u_queue.i_push[k];
          if (p.valid && p.req.we) word_pushes[longint'(p.req.word)*8+p.bank]++;
        end
      end
    end
  end

  function automatic void clear_ecc(longint unsigned addr);
    ecc_bad[(addr-TCM_BASE)/8]       = 1'b0;
    ecc_bad_model[(addr-TCM_BASE)/8] = 1'b0;
  endfunction

  function automatic void clear_counts();
    for (int unsigned w = 0; w < TCM_SIZE / 8; w++) word_reqs[w] = 0;
    for (int unsigned w = 0; w < TCM_SIZE / 8; w++) word_pushes[w] = 0;
    for (int unsigned a = 0; a < TCM_SIZE; a++) byte_writes[a] = 0;
  endfunction

  // words each active segment touches, counted once per segment, up to the expected fault
  function automatic void expected_words(insn_c x, ref int unsigned want[longint unsigned]);
    int unsigned eb;
    int unsigned last;
    eb   = 1 << x.eew;
    last = x.exp_fault ? x.exp_elem : x.vl;
    want.delete();
    for (int unsigned e = x.vstart; e < last; e++) begin
      longint unsigned first_word;
      longint unsigned final_word;
      if (!x.vm && !v0_bit(e)) continue;
      first_word = (elem_addr(x, e, 0) - TCM_BASE) / 8;
      final_word = (elem_addr(x, e, x.nf) + eb - 1 - TCM_BASE) / 8;
      for (longint unsigned w = first_word; w <= final_word; w++) begin
        if (want.exists(w)) want[w]++;
        else want[w] = 1;
      end
    end
  endfunction

  function automatic void check_words(string name, insn_c x);
    int unsigned     want[longint unsigned];
    int unsigned     bad;
    int unsigned     total_want;
    int unsigned     total_got;
    expected_words(x, want);
    bad        = 0;
    total_want = 0;
    total_got  = 0;
    foreach (want[w]) total_want += want[w];
    for (int unsigned w = 0; w < TCM_SIZE / 8; w++) begin
      int unsigned expect_count;
      int unsigned got;
      got = x.store ? word_pushes[w] : word_reqs[w];
      total_got += got;
      expect_count = want.exists(w) ? want[w] : 0;
      if (got != expect_count) begin
        bad++;
        if (bad < 4) begin
          fail($sformatf("%s: word %h got %0d requests, expected %0d", name, w * 8, got,
                         expect_count));
        end
      end
      if (x.store && word_reqs[w] > 2 * word_pushes[w]) begin
        bad++;
        if (bad < 4) begin
          fail($sformatf("%s: word %h took %0d bank slots for %0d queued words", name, w * 8,
                         word_reqs[w], word_pushes[w]));
        end
      end
    end
    checks++;
    if (verbose || bad != 0) begin
      $display("  %s: %0d bank requests, %0d expected", name, total_got, total_want);
    end
  endfunction

  function automatic insn_c seg_insn(bit store, mem_mode_e mode, int unsigned eew, int unsigned nf,
                                     int unsigned offset);
    insn_c x;
    x        = new_insn(store, mode, eew);
    x.nf     = nf - 1;
    x.dregs  = 1;
    x.vl     = 64 / (1 << eew) < 12 ? 64 / (1 << eew) : 12;
    x.base   = TCM_BASE + 24576 + offset;
    // 128 bytes apart puts every segment in bank 0
    x.stride = 128;
    x.vd     = store ? 8 : 16;
    return x;
  endfunction

  // indices 128 bytes apart in a shuffled order, every segment in bank 0
  function automatic void bank0_index(insn_c x);
    int unsigned ib;
    int unsigned order[$];
    ib = 1 << x.ieew;
    for (int unsigned e = 0; e < x.vl; e++) order.push_back(e);
    order.shuffle();
    for (int unsigned e = 0; e < x.vl; e++) begin
      longint unsigned value;
      value = longint'(order[e]) * 128;
      for (int b = 0; b < ib; b++) begin
        longint unsigned pos;
        pos                            = longint'(x.vs2) * 64 + longint'(e) * ib + b;
        vrf[pos/32][(pos%32)*8+:8]     = value[b*8+:8];
        ref_vrf[pos/32][(pos%32)*8+:8] = value[b*8+:8];
      end
    end
  endfunction

  // one request per word a segment touches, stores merge their fields first
  task automatic test_seg_words(bit loads);
    int unsigned shapes[12][3] = '{
        '{0, 2, 0},
        '{0, 3, 5},
        '{0, 8, 0},
        '{0, 8, 3},
        '{1, 3, 6},
        '{1, 4, 0},
        '{1, 8, 2},
        '{2, 2, 4},
        '{2, 5, 4},
        '{2, 8, 0},
        '{3, 2, 0},
        '{3, 8, 0}
    };
    foreach (shapes[s]) begin
      for (int unsigned m = 0; m < 3; m++) begin
        insn_c     x;
        mem_mode_e mode;
        string     kind;
        string     name;
        mode = m == 0 ? MM_STRIDE : m == 1 ? MM_IDX_UNORD : MM_UNIT;
        x = seg_insn(!loads, mode, shapes[s][0], shapes[s][1], shapes[s][2] << shapes[s][0]);
        if (mode == MM_IDX_UNORD) begin
          x.ieew = 1;
          bank0_index(x);
        end
        x.vm = (s % 3) != 2;
        kind = loads ? "load" : "store";
        name = $sformatf("segment %s mode %0d eew %0d fields %0d offset %0d", kind, mode,
                         8 << shapes[s][0], shapes[s][1], shapes[s][2]);
        clear_counts();
        count_reqs = 1'b1;
        batch.push_back(x);
        run_batch(name);
        count_reqs = 1'b0;
        check_words(name, x);
      end
    end
  endtask

  // every field from (first, 0) up to but not including (stop_elem, stop_field) written exactly
  // once since the counts were cleared, every other field never
  function automatic void check_range(string name, insn_c x, int unsigned first,
                                      int unsigned stop_elem, int unsigned stop_field);
    int unsigned eb;
    int unsigned bad;
    eb  = 1 << x.eew;
    bad = 0;
    for (int unsigned e = 0; e < x.vl; e++) begin
      for (int unsigned f = 0; f <= x.nf; f++) begin
        longint unsigned a;
        int unsigned     want;
        a    = elem_addr(x, e, f) - TCM_BASE;
        want = e >= first && (e < stop_elem || (e == stop_elem && f < stop_field)) &&
            (x.vm || v0_bit(e)) ? 1 : 0;
        for (int unsigned b = 0; b < eb; b++) begin
          if (byte_writes[a+b] != want) begin
            bad++;
            if (bad < 4) begin
              fail($sformatf("%s: segment %0d field %0d written %0d times, expected %0d", name, e,
                             f, byte_writes[a+b], want));
            end
          end
        end
      end
    end
    checks++;
  endfunction

  // a store that faults at a middle field writes the fields below it once, and its resume from
  // the faulting segment writes the rest once
  task automatic test_seg_store_fault();
    insn_c x;
    insn_c y;

    // PMP: writes granted below the boundary, read-only above it, user mode
    x = seg_insn(1'b1, MM_UNIT, 2, 4, 0);
    x.vl = 8;
    pmp_cfg = '0;
    pmp_addr = '0;
    priv = 2'd0;
    pmp_cfg[0] = 8'h0b;
    pmp_addr[0] = PMP_ADDR_W'((x.base + 16 * 3 + 8) >> 2);
    pmp_cfg[1] = 8'h09;
    pmp_addr[1] = PMP_ADDR_W'(64'h1_0000_0000 >> 2);
    clear_counts();
    batch.push_back(x);
    run_batch("segment store PMP fault at field 2");
    if (x.exp_elem != 3 || x.exp_tval != x.base + 16 * 3 + 8)
      fail("segment store PMP fault: reference disagrees with the hand count");
    check_range("segment store PMP fault at field 2", x, 0, 3, 2);
    pmp_open();
    y = seg_insn(1'b1, MM_UNIT, 2, 4, 0);
    y.vl = 8;
    y.vstart = 3;
    clear_counts();
    batch.push_back(y);
    run_batch("segment store resume at segment 3");
    check_range("segment store resume at segment 3", y, 3, 8, 0);
    clear_counts();

    // a double-bit error under the second word of segment 2, whose fields 2 and 3 it holds
    x = seg_insn(1'b1, MM_STRIDE, 0, 4, 6);
    x.vl = 6;
    set_ecc(x.base + 2 * 128 + 2);
    batch.push_back(x);
    run_batch("segment store ECC fault at field 2");
    if (x.exp_elem != 2 || x.exp_tval != x.base + 2 * 128 + 2)
      fail("segment store ECC fault: reference disagrees with the hand count");
    check_range("segment store ECC fault at field 2", x, 0, 2, 2);
    clear_ecc(x.base + 2 * 128 + 2);
    y = seg_insn(1'b1, MM_STRIDE, 0, 4, 6);
    y.vl = 6;
    y.vstart = 2;
    clear_counts();
    batch.push_back(y);
    run_batch("segment store resume at segment 2");
    check_range("segment store resume at segment 2", y, 2, 6, 0);

    // indexed, EEW 64: the fault is on field 5 of the segment the mask leaves fourth
    x = seg_insn(1'b1, MM_IDX_ORD, 3, 8, 0);
    x.ieew = 3;
    x.vl = 6;
    x.vm = 1'b0;
    bank0_index(x);
    for (int unsigned e = 0; e < 8; e++) begin
      ref_vrf[0][e] = e != 1;
      vrf[0][e]     = e != 1;
    end
    clear_counts();
    begin
      longint unsigned a;
      a = elem_addr(x, 4, 5);
      pmp_cfg = '0;
      pmp_addr = '0;
      priv = 2'd0;
      pmp_cfg[0] = 8'h0b;
      pmp_addr[0] = PMP_ADDR_W'(a >> 2);
      pmp_cfg[1] = 8'h09;
      pmp_addr[1] = PMP_ADDR_W'((a + 8) >> 2);
      pmp_cfg[2] = 8'h0b;
      pmp_addr[2] = PMP_ADDR_W'(64'h1_0000_0000 >> 2);
    end
    batch.push_back(x);
    run_batch("indexed segment store PMP fault at field 5");
    if (x.exp_elem != 4 || x.exp_tval != elem_addr(x, 4, 5))
      fail("indexed segment store fault: reference disagrees with the hand count");
    check_range("indexed segment store PMP fault at field 5", x, 0, 4, 5);
    pmp_open();
    clear_counts();
  endtask

  // a segment load that faults at a middle field writes the fields below it, masked-off segments
  // are never read, and a fault-only-first form trims vl at a later segment
  task automatic test_seg_load_fault();
    insn_c x;
    insn_c y;

    // PMP: reads granted below the boundary, nothing above it, user mode
    x = seg_insn(1'b0, MM_UNIT, 2, 4, 0);
    x.vl = 8;
    pmp_cfg = '0;
    pmp_addr = '0;
    priv = 2'd0;
    pmp_cfg[0] = 8'h09;
    pmp_addr[0] = PMP_ADDR_W'((x.base + 16 * 3 + 8) >> 2);
    pmp_cfg[1] = 8'h08;
    pmp_addr[1] = PMP_ADDR_W'(64'h1_0000_0000 >> 2);
    batch.push_back(x);
    run_batch("segment load PMP fault at field 2");
    if (x.exp_elem != 3 || x.exp_tval != x.base + 16 * 3 + 8)
      fail("segment load PMP fault: reference disagrees with the hand count");
    pmp_open();
    y = seg_insn(1'b0, MM_UNIT, 2, 4, 0);
    y.vl = 8;
    y.vstart = 3;
    batch.push_back(y);
    run_batch("segment load resume at segment 3");

    // a double-bit error under the second word of segment 2, whose fields 2 and 3 it holds
    x = seg_insn(1'b0, MM_STRIDE, 0, 4, 6);
    x.vl = 6;
    set_ecc(x.base + 2 * 128 + 2);
    batch.push_back(x);
    run_batch("segment load ECC fault at field 2");
    if (x.exp_elem != 2 || x.exp_tval != x.base + 2 * 128 + 2)
      fail("segment load ECC fault: reference disagrees with the hand count");
    clear_ecc(x.base + 2 * 128 + 2);

    // indexed, EEW 64: a masked-off segment sits on a double-bit error, the fault is on field 5
    // of the segment the mask leaves fourth
    x = seg_insn(1'b0, MM_IDX_UNORD, 3, 8, 0);
    x.ieew = 3;
    x.vl = 6;
    x.vm = 1'b0;
    bank0_index(x);
    for (int unsigned e = 0; e < 8; e++) begin
      ref_vrf[0][e] = e != 1;
      vrf[0][e]     = e != 1;
    end
    set_ecc(elem_addr(x, 1, 0));
    set_ecc(elem_addr(x, 1, 7));
    set_ecc(elem_addr(x, 4, 5));
    clear_counts();
    count_reqs = 1'b1;
    batch.push_back(x);
    run_batch("indexed segment load ECC fault at field 5");
    count_reqs = 1'b0;
    if (x.exp_elem != 4 || x.exp_tval != elem_addr(x, 4, 5))
      fail("indexed segment load fault: reference disagrees with the hand count");
    if (word_reqs[(elem_addr(x, 1, 0)-TCM_BASE)/8] != 0 ||
        word_reqs[(elem_addr(x, 1, 7)-TCM_BASE)/8] != 0)
      fail("indexed segment load read a masked-off segment");
    for (int unsigned w = 0; w < TCM_SIZE / 8; w++) begin
      ecc_bad[w]       = 1'b0;
      ecc_bad_model[w] = 1'b0;
    end

    // fault-only-first: a later segment trims vl and keeps its fields below the fault, segment 0
    // faults
    for (int unsigned n = 0; n < 2; n++) begin
      x = new_insn(1'b0, MM_FOF, 1);
      x.nf = 2;
      x.vl = 20;
      x.base = TCM_BASE + 57344 + (n == 0 ? 0 : 32 - 4);
      pmp_cfg = '0;
      pmp_addr = '0;
      priv = 2'd0;
      pmp_cfg[0] = 8'h09;
      pmp_addr[0] = PMP_ADDR_W'((TCM_BASE + 57344 + 32) >> 2);
      pmp_cfg[1] = 8'h08;
      pmp_addr[1] = PMP_ADDR_W'(64'h1_0000_0000 >> 2);
      batch.push_back(x);
      run_batch($sformatf("segment fault-only-first %0d", n));
      if (n == 0 && (!x.exp_trim || x.exp_elem != 5))
        fail("segment fault-only-first: reference does not trim at segment 5");
      if (n == 1 && (!x.exp_fault || x.exp_elem != 0))
        fail("segment fault-only-first: reference does not fault at segment 0");
    end
    pmp_open();

    // AXI: words are read as aligned containers, SLVERR stops the segment at its field
    x = new_insn(1'b0, MM_STRIDE, 1);
    x.nf = 2;
    x.vl = 24;
    x.stride = 10;
    x.base = AXI_BASE + 2048 + 2;
    x.vm = 1'b0;
    batch.push_back(x);
    run_batch("strided segment load from AXI");
    x = new_insn(1'b0, MM_STRIDE, 0);
    x.nf = 5;
    x.vl = 16;
    x.stride = 6;
    x.base = AXI_ERR_BASE - 6 * 7 - 3;
    batch.push_back(x);
    run_batch("segment load from AXI into an error page");
    if (x.exp_elem != 7 || x.exp_tval != AXI_ERR_BASE)
      fail("AXI segment load fault: reference disagrees with the hand count");
  endtask

  // a segment across two granting regions is checked field by field
  task automatic test_pmp_straddle();
    for (int unsigned n = 0; n < 16; n++) begin
      insn_c           x;
      longint unsigned boundary;
      bit              deny;
      int unsigned     eew;
      eew  = n % 2 ? 2 : 1;
      deny = n >= 8;
      x    = seg_insn((n / 4) % 2 == 1, MM_STRIDE, eew, 4, 0);
      x.vl = 6;
      x.base = TCM_BASE + 32768 + ((n / 2) % 2 ? 0 : 4);
      // regions meet inside segment 3, after its first field
      boundary = x.base + 3 * 128 + (1 << eew);
      boundary = (boundary + 3) & ~64'h3;
      pmp_cfg = '0;
      pmp_addr = '0;
      priv = 2'd0;
      pmp_cfg[0] = 8'h0b;
      pmp_addr[0] = PMP_ADDR_W'(boundary >> 2);
      pmp_cfg[1] = deny ? 8'h08 : 8'h0b;
      pmp_addr[1] = PMP_ADDR_W'((boundary + 64) >> 2);
      pmp_cfg[2] = 8'h0b;
      pmp_addr[2] = PMP_ADDR_W'(64'h1_0000_0000 >> 2);
      clear_counts();
      batch.push_back(x);
      run_batch($sformatf("PMP straddle %0d", n));
      if (!deny && x.exp_fault) fail($sformatf("PMP straddle %0d: reference faults", n));
      if (deny && (!x.exp_fault || x.exp_elem != 3 || x.exp_tval != boundary)) begin
        fail($sformatf("PMP straddle %0d: reference fault %0d at %0d, %h", n, x.exp_fault,
                       x.exp_elem, x.exp_tval));
      end
      if (x.store) begin
        check_range($sformatf("PMP straddle %0d", n), x, 0, deny ? 3 : x.vl,
                    deny ? int'((boundary - elem_addr(x, 3, 0)) >> eew) : 0);
      end
    end
    pmp_open();
  endtask

  // indexed loads with a few active elements meet ceil(8n/7) + 20 cycles from issue
  task automatic test_sparse();
    int unsigned shapes[4][2] = '{'{0, 0}, '{0, 3}, '{3, 3}, '{1, 2}};
    int unsigned worst_over;
    worst_over = 0;
    tcm_ready_pct = 100;
    gnt_pct = 100;
    issue_pct = 100;
    foreach (shapes[s]) begin
      for (int unsigned active = 1; active <= 16; active = active * 2) begin
        insn_c       x;
        int unsigned eb;
        int unsigned ib;
        int unsigned bound;
        int unsigned took;
        eb = 1 << shapes[s][0];
        ib = 1 << shapes[s][1];
        x = new_insn(1'b0, MM_IDX_UNORD, shapes[s][0]);
        x.ieew = shapes[s][1];
        x.dregs = 8 * eb / (ib > eb ? ib : eb);
        x.vl = x.dregs * 64 / eb;
        x.vm = 1'b0;
        x.vd = 16;
        x.base = TCM_BASE + 40960;
        for (int unsigned e = 0; e < x.vl; e++) begin
          longint unsigned value;
          value = (longint'(e) * 40 * eb) % 4096;
          for (int b = 0; b < ib; b++) begin
            longint unsigned pos;
            pos                            = longint'(x.vs2) * 64 + longint'(e) * ib + b;
            vrf[pos/32][(pos%32)*8+:8]     = value[b*8+:8];
            ref_vrf[pos/32][(pos%32)*8+:8] = value[b*8+:8];
          end
        end
        // active elements at the end, where every earlier group must be passed
        for (int unsigned e = 0; e < 512; e++) begin
          ref_vrf[e/256][e%256] = e < x.vl && e >= x.vl - active;
          vrf[e/256][e%256]     = ref_vrf[e/256][e%256];
        end
        batch.push_back(x);
        run_batch($sformatf("sparse eew %0d index %0d active %0d", 8 * eb, 8 * ib, active));
        bound = (8 * active + 6) / 7 + 20;
        took  = int'(x.done_cycle - x.issue_cycle);
        if (verbose || took > bound) begin
          $display("  sparse eew %0d index %0d vl %0d active %0d: %0d cycles, bound %0d", 8 * eb,
                   8 * ib, x.vl, active, took, bound);
        end
        if (took > bound) begin
          fail($sformatf("sparse eew %0d index %0d active %0d: %0d cycles over %0d", 8 * eb,
                         8 * ib, active, took, bound));
        end
        if (took > bound && took - bound > worst_over) worst_over = took - bound;
      end
    end
    randomize_regs();
    tcm_ready_pct = 80;
    gnt_pct = 60;
    issue_pct = 80;
  endtask

  // strided, unit-stride and segment accesses whose active elements are the last few of a full
  // group, that resume near the end, or whose only active elements are the first and last of the
  // first chunk: the window sends only the chunks with an active element and a walk steps over
  // inactive segments, so each must finish within the figure of an indexed access that moves as
  // many elements
  task automatic test_sparse_forms();
    mem_mode_e   modes [4] = '{MM_STRIDE, MM_UNIT, MM_UNIT, MM_STRIDE};
    int unsigned nfs   [4] = '{0, 0, 1, 2};
    tcm_ready_pct = 100;
    gnt_pct = 100;
    issue_pct = 100;
    foreach (modes[m]) begin
      for (int unsigned store = 0; store < 2; store++) begin
        for (int unsigned eew = 0; eew < 4; eew += 3) begin
          for (int unsigned active = 1; active <= 4; active = active * 4) begin
            for (int unsigned resume = 0; resume < 3; resume++) begin
              insn_c       x;
              int unsigned eb;
              int unsigned n;
              int unsigned bound;
              int unsigned took;
              int unsigned ends;
              string       name;
              if (resume == 2 && active != 1) continue;
              eb = 1 << eew;
              x = new_insn(store[0], modes[m], eew);
              x.nf = nfs[m];
              x.dregs = 8 / (x.nf + 1);
              if (x.dregs > 4) x.dregs = 8;
              else if (x.dregs > 2) x.dregs = 2;
              x.vl = x.dregs * 64 / eb;
              x.base = TCM_BASE + 8192;
              x.stride = modes[m] == MM_STRIDE ? longint'(3 * eb * (x.nf + 1)) : 0;
              // masked: the last active elements; resumed: unmasked from vl - active; ends: the
              // first and last element of the first chunk
              x.vm = resume == 1;
              x.vstart = resume == 1 ? x.vl - active : 0;
              ends = 32 / eb;
              if (resume != 1) begin
                for (int unsigned e = 0; e < 512; e++) begin
                  if (resume == 2) ref_vrf[e/256][e%256] = e == 0 || e == ends - 1;
                  else ref_vrf[e/256][e%256] = e < x.vl && e >= x.vl - active;
                  vrf[e/256][e%256] = ref_vrf[e/256][e%256];
                end
              end
              name = $sformatf("%s %s eew %0d nf %0d %s %0d", store[0] ? "store" : "load",
                               modes[m] == MM_STRIDE ? "strided" : "unit-stride", 8 * eb,
                               x.nf + 1,
                               resume == 2 ? "masked, ends of" : (resume == 1 ? "vstart, last" :
                                                                  "masked, last"),
                               resume == 2 ? ends : active);
              batch.push_back(x);
              run_batch(name);
              n = (resume == 2 ? 2 : active) * (x.nf + 1);
              bound = (8 * n + 6) / 7 + 20;
              took = int'(x.done_cycle - x.issue_cycle);
              if (verbose || took > bound) begin
                $display("  sparse %s, vl %0d: %0d cycles, bound %0d", name, x.vl, took, bound);
              end
              if (took > bound) fail($sformatf("sparse %s: %0d cycles over %0d", name, took, bound));
            end
          end
        end
      end
    end
    randomize_regs();
    tcm_ready_pct = 80;
    gnt_pct = 60;
    issue_pct = 80;
  endtask

  // watchdog aborts of segment stores on slow banks: the fields performed form a prefix in
  // (segment, field) order that ends inside the reported segment, and the resume writes the rest
  task automatic test_seg_watchdog();
    gnt_pct       = 100;
    issue_pct     = 100;
    tcm_slot_mode = 1'b1;
    for (int unsigned n = 0; n < 24; n++) begin
      insn_c       x;
      insn_c       y;
      mem_mode_e   mode;
      int unsigned eew;
      int unsigned fields;
      int unsigned waited;
      int unsigned stop_field;
      int unsigned bad;
      string       name;
      mode   = n % 3 == 0 ? MM_UNIT : (n % 3 == 1 ? MM_STRIDE : MM_IDX_UNORD);
      eew    = $urandom_range(3);
      fields = $urandom_range(2, eew == 3 ? 8 : 8);
      x      = seg_insn(1'b1, mode, eew, fields, $urandom_range(7) & ~((1 << eew) - 1) & 7);
      if (mode == MM_IDX_UNORD) begin
        x.ieew = 1;
        bank0_index(x);
      end
      name = $sformatf("segment store watchdog %0d", n);
      tcm_ready_pct = $urandom_range(20, 90);
      clear_counts();
      ctrl.wdog_budget = $urandom_range(4, 50);
      x.wdog = 1'b1;
      x.tag = next_tag;
      next_tag = (next_tag + 1) % WINDOW;
      make_ops(x);
      @(posedge clk);
      inflight.push_back(x);
      foreach (x.ops[j]) begin
        op_queue.push_back(x.ops[j]);
        op_owner.push_back(x);
      end
      waited = 0;
      while ((inflight.size() != 0 || op_queue.size() != 0 || flush_wait != 0 || flush) &&
             waited < BATCH_TIMEOUT) begin
        @(posedge clk);
        waited++;
      end
      repeat (8) @(posedge clk);
      ctrl.wdog_budget = WDOG_BUDGET_RESET;
      if (!x.seen_done) begin
        fail($sformatf("%s: never completed", name));
        inflight.delete();
        op_queue.delete();
        op_owner.delete();
        reset_dut(3);
        sync_models();
        continue;
      end
      if (x.got_written != 0) fail($sformatf("%s: %0d counted as written", name, x.got_written));

      // the fields performed in the reported segment
      stop_field = 0;
      if (x.got_fault) begin
        while (stop_field <= x.nf &&
               byte_writes[elem_addr(x, x.got_elem, stop_field)-TCM_BASE] != 0) begin
          stop_field++;
        end
        if (verbose) begin
          $display("  %s: abort at segment %0d after field %0d", name, x.got_elem, stop_field);
        end
      end
      bad = errors;
      check_range(name, x, 0, x.got_fault ? x.got_elem : x.vl, stop_field);
      y = clone(x);
      y.wdog = 1'b0;
      if (x.got_fault) y.vl = x.got_elem;
      ref_run(y);
      for (int unsigned f = 0; f < stop_field; f++) ref_field(x, x.got_elem, f);
      compare(name);

      // resume from the reported segment
      if (x.got_fault && errors == bad) begin
        y = clone(x);
        y.wdog = 1'b0;
        y.vstart = x.got_elem;
        clear_counts();
        batch.push_back(y);
        run_batch({name, " resumed"});
        check_range({name, " resumed"}, y, x.got_elem, x.vl, 0);
      end
    end
    tcm_slot_mode = 1'b0;
    tcm_ready_pct = 80;
    gnt_pct       = 60;
    issue_pct     = 80;
  endtask

  // a field of a segment load holds the memory bytes in the dut's registers
  function automatic bit field_loaded(insn_c x, int unsigned e, int unsigned f);
    int unsigned     eb;
    longint unsigned a;
    eb = 1 << x.eew;
    a  = elem_addr(x, e, f);
    for (int unsigned b = 0; b < eb; b++) begin
      longint unsigned pos;
      pos = longint'(x.vd + f * x.dregs) * 64 + longint'(e) * eb + b;
      if (vrf[pos/32][(pos%32)*8+:8] != ref_tcm[a-TCM_BASE+b]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // watchdog aborts of segment loads on slow banks: the fields written form a prefix in
  // (segment, field) order that ends inside the reported segment, and the resume loads the rest
  task automatic seg_load_abort(insn_c x, int unsigned budget, string name);
    insn_c       y;
    int unsigned waited;
    int unsigned stop_field;
    ctrl.wdog_budget = budget;
    x.wdog = 1'b1;
    x.tag = next_tag;
    next_tag = (next_tag + 1) % WINDOW;
    make_ops(x);
    @(posedge clk);
    inflight.push_back(x);
    foreach (x.ops[j]) begin
      op_queue.push_back(x.ops[j]);
      op_owner.push_back(x);
    end
    waited = 0;
    while ((inflight.size() != 0 || op_queue.size() != 0 || flush_wait != 0 || flush) &&
           waited < BATCH_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    repeat (8) @(posedge clk);
    ctrl.wdog_budget = WDOG_BUDGET_RESET;
    if (!x.seen_done) begin
      fail($sformatf("%s: never completed", name));
      inflight.delete();
      op_queue.delete();
      op_owner.delete();
      reset_dut(3);
      sync_models();
      return;
    end

    // the fields written in the reported segment
    stop_field = 0;
    if (x.got_fault) begin
      while (stop_field <= x.nf && field_loaded(x, x.got_elem, stop_field)) stop_field++;
      if (verbose) begin
        $display("  %s: abort at segment %0d after field %0d", name, x.got_elem, stop_field);
      end
    end
    y = clone(x);
    y.wdog = 1'b0;
    if (x.got_fault) y.vl = x.got_elem;
    ref_run(y);
    if (x.got_fault && (x.vm || v0_bit(x.got_elem))) begin
      for (int unsigned f = 0; f < stop_field; f++) ref_field(x, x.got_elem, f);
    end
    compare(name);

    // resume from the reported segment
    if (x.got_fault) begin
      y = clone(x);
      y.wdog = 1'b0;
      y.vstart = x.got_elem;
      batch.push_back(y);
      run_batch({name, " resumed"});
    end
  endtask

  task automatic test_seg_load_watchdog();
    gnt_pct       = 100;
    issue_pct     = 100;
    tcm_slot_mode = 1'b1;
    for (int unsigned n = 0; n < 18; n++) begin
      insn_c       x;
      mem_mode_e   mode;
      int unsigned eew;
      // fresh destinations, so a field left unwritten never matches memory by accident
      randomize_regs();
      mode = n % 3 == 0 ? MM_UNIT : (n % 3 == 1 ? MM_STRIDE : MM_IDX_UNORD);
      eew  = $urandom_range(3);
      x    = seg_insn(1'b0, mode, eew, $urandom_range(2, 8),
                      $urandom_range(7) & ~((1 << eew) - 1) & 7);
      if (mode == MM_IDX_UNORD) begin
        x.ieew = 1;
        bank0_index(x);
      end
      x.vm = n % 4 != 3;
      tcm_ready_pct = $urandom_range(20, 90);
      seg_load_abort(x, $urandom_range(4, 50), $sformatf("segment load watchdog %0d", n));
    end

    // every budget over an eight-field load of two groups, so the abort meets each group
    // before, in and after its walk and between its walk and its last field op
    tcm_ready_pct = 100;
    for (int unsigned budget = 4; budget <= 40; budget++) begin
      insn_c x;
      randomize_regs();
      x      = seg_insn(1'b0, MM_IDX_UNORD, 3, 8, 0);
      x.ieew = 3;
      x.vl   = 8;
      bank0_index(x);
      seg_load_abort(x, budget, $sformatf("two-group segment load watchdog, budget %0d", budget));
    end
    tcm_slot_mode = 1'b0;
    tcm_ready_pct = 80;
    gnt_pct       = 60;
    issue_pct     = 80;
  endtask

  // the sparse bound check runs in an invocation of its own (+only=sparse)
  task automatic test_segment_cases();
    test_seg_words(1'b0);
    test_seg_store_fault();
    test_seg_load_fault();
    test_pmp_straddle();
    test_seg_watchdog();
    test_seg_load_watchdog();
  endtask
