module tb_vrf;
  import aly_pkg::*;

  localparam int unsigned CYCLES = 40000;

  logic               clk;
  logic               rst_n;
  vrf_rd_t            rd            [VRF_RD_PORTS];
  logic    [EG_W-1:0] rd_data       [VRF_RD_PORTS];
  vrf_wr_t            wr            [VRF_WR_PORTS];
  logic    [VLEN-1:0] v0;
  logic    [VLEN-1:0] v0_next;

  logic    [VLEN-1:0] model         [   NUM_VREGS];
  logic    [EG_W-1:0] expect_data   [VRF_RD_PORTS];
  logic               expect_valid  [VRF_RD_PORTS];
  int                 errors;
  int                 reads_checked;
  int                 through_hits;
  int                 mode_count    [           4];

  aly_vrf u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_rd     (rd),
      .o_rd_data(rd_data),
      .i_wr     (wr),
      .o_v0     (v0),
      .o_v0_next(v0_next)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic logic [63:0] rand64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic logic [EG_W-1:0] rand_eg();
    logic [EG_W-1:0] value;
    for (int i = 0; i < EG_W / 32; i++) value[i*32+:32] = $urandom();
    return value;
  endfunction

  // register bits a write request touches, and the values it leaves there
  // the model has no use for the tag and status fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void place(input vrf_wr_t w, output int reg_index,
                                output logic [VLEN-1:0] bits, output logic [VLEN-1:0] values);
    int row;
    int width;
    bits = '0;
    values = '0;
    reg_index = int'(w.dst.eg) / 2;
    row = int'(w.dst.eg) % 2;
    width = 8 << int'(w.sew);
    case (w.dst.mode)
      WM_FULL: begin
        for (int j = 0; j < EG_W / width; j++) begin
          if (w.elem_en[j]) begin
            for (int i = 0; i < width; i++) begin
              bits[row*EG_W+j*width+i]   = 1'b1;
              values[row*EG_W+j*width+i] = w.data[j*width+i];
            end
          end
        end
      end
      WM_NARROW: begin
        for (int j = 0; j < EG_W / width; j++) begin
          if (w.elem_en[j]) begin
            for (int i = 0; i < width / 2; i++) begin
              int packed_bit;
              packed_bit = j * width / 2 + i;
              bits[row*EG_W+int'(w.dst.half)*EG_W/2+packed_bit] = 1'b1;
              values[row*EG_W+int'(w.dst.half)*EG_W/2+packed_bit] =
                  w.data[(packed_bit/32)*64+packed_bit%32];
            end
          end
        end
      end
      WM_MASK: begin
        for (int j = 0; j < EG_W / width; j++) begin
          if (w.elem_en[j]) begin
            int lane_bits;
            lane_bits = 64 / width;
            bits[int'(w.dst.midx)*(EG_W/width)+j] = 1'b1;
            values[int'(w.dst.midx)*(EG_W/width)+j] = w.data[(j/lane_bits)*64+j%lane_bits];
          end
        end
      end
      default: begin
        for (int x = int'(w.elem_en[8:0]); x < int'(w.elem_en[17:9]); x++) begin
          bits[row*EG_W+x]   = 1'b1;
          values[row*EG_W+x] = w.data[x];
        end
      end
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [EG_W-1:0] spread_view(logic [EG_W-1:0] eg, int k_log2, int part);
    logic [EG_W-1:0] out;
    int k;
    int bytes;
    out = '0;
    k = 1 << k_log2;
    bytes = 8 / k;
    for (int l = 0; l < LANES; l++) begin
      for (int i = 0; i < bytes * 8; i++) begin
        out[l*64+i] = eg[(part*(32/k)+l*bytes)*8+i];
      end
    end
    return out;
  endfunction

  function automatic vrf_wr_t random_write();
    vrf_wr_t w;
    int first;
    w = '0;
    w.valid = ($urandom_range(0, 3) != 0);
    w.tag = TAG_W'($urandom());
    w.data = rand_eg();
    w.dst.mode = wmode_e'($urandom_range(0, 3));
    w.dst.eg = EG_IDX_W'($urandom_range(0, NUM_EGS - 1));
    w.dst.half = 1'($urandom());
    w.dst.eg_done = 1'($urandom());
    w.sew = sew_e'($urandom_range(0, 3));
    w.elem_en = $urandom();
    if ($urandom_range(0, 3) == 0) w.elem_en = '1;
    if (w.dst.mode == WM_NARROW && w.sew == SEW8) w.sew = SEW16;
    if (w.dst.mode == WM_MASK) begin
      w.dst.eg[0] = 1'b0;
      w.dst.midx  = 5'($urandom_range(0, (w.sew == SEW8) ? 15 : 31));
    end
    if (w.dst.mode == WM_BITS) begin
      first = $urandom_range(0, 256);
      w.elem_en = '0;
      w.elem_en[8:0] = 9'(first);
      w.elem_en[17:9] = 9'($urandom_range(first, 256));
    end
    if ($urandom_range(0, 15) == 0) w.dst.eg = '0;
    return w;
  endfunction

  task automatic check_outputs();
    for (int r = 0; r < VRF_RD_PORTS; r++) begin
      if (expect_valid[r]) begin
        reads_checked++;
        if (rd_data[r] !== expect_data[r]) begin
          errors++;
          if (errors < 20)
            $display("ERROR read port %0d: got %h want %h", r, rd_data[r], expect_data[r]);
        end
      end
    end
    if (v0 !== model[0]) begin
      errors++;
      if (errors < 20) $display("ERROR v0 shadow: got %h want %h", v0, model[0]);
    end
  endtask

  task automatic cycle(bit reset);
    int reg_index[VRF_WR_PORTS];
    logic [VLEN-1:0] bits[VRF_WR_PORTS];
    logic [VLEN-1:0] values[VRF_WR_PORTS];

    @(negedge clk);
    check_outputs();

    rst_n = !reset;
    for (int p = 0; p < VRF_WR_PORTS; p++) begin
      wr[p] = random_write();
    end
    // the two ports never touch the same bits in one cycle
    if ($urandom_range(0, 3) == 0) begin
      wr[1].dst = wr[0].dst;
      wr[1].sew = wr[0].sew;
      wr[1].elem_en = ~wr[0].elem_en;
      if (wr[0].dst.mode == WM_BITS) begin
        wr[1].dst.mode = WM_FULL;
        wr[1].elem_en  = '0;
      end
    end
    for (int p = 0; p < VRF_WR_PORTS; p++) begin
      place(wr[p], reg_index[p], bits[p], values[p]);
    end
    if (wr[0].valid && wr[1].valid && reg_index[0] == reg_index[1] && (bits[0] & bits[1]) != '0) begin
      wr[1].valid = 1'b0;
    end

    for (int r = 0; r < VRF_RD_PORTS; r++) begin
      rd[r].valid = ($urandom_range(0, 4) != 0);
      rd[r].eg = EG_IDX_W'($urandom_range(0, NUM_EGS - 1));
      if ($urandom_range(0, 1) == 0) begin
        rd[r].eg = wr[$urandom_range(0, 1)].dst.eg;
        rd[r].eg[0] = 1'($urandom());
      end
      rd[r].spread = 2'($urandom());
      rd[r].part   = 3'($urandom_range(0, (1 << rd[r].spread) - 1));
    end

    // writes land before the reads of the same cycle
    if (reset) begin
      for (int v = 0; v < NUM_VREGS; v++) model[v] = '0;
    end else begin
      for (int p = 0; p < VRF_WR_PORTS; p++) begin
        if (wr[p].valid) begin
          model[reg_index[p]] = (model[reg_index[p]] & ~bits[p]) | (values[p] & bits[p]);
          mode_count[wr[p].dst.mode]++;
        end
      end
    end
    // the v0 value after this cycle's writes, ahead of the shadow
    #1;
    if (!reset && v0_next !== model[0]) begin
      errors++;
      if (errors < 20) $display("ERROR v0 next: got %h want %h", v0_next, model[0]);
    end
    for (int r = 0; r < VRF_RD_PORTS; r++) begin
      int reg_r;
      int row_r;
      reg_r = int'(rd[r].eg) / 2;
      row_r = int'(rd[r].eg) % 2;
      expect_valid[r] = rd[r].valid && !reset;
      expect_data[r] =
          spread_view(model[reg_r][row_r*EG_W+:EG_W], int'(rd[r].spread), int'(rd[r].part));
      for (int p = 0; p < VRF_WR_PORTS; p++) begin
        if (!reset && rd[r].valid && wr[p].valid && reg_index[p] == reg_r && bits[p][row_r*EG_W+:EG_W] != '0) begin
          through_hits++;
        end
      end
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    reads_checked = 0;
    through_hits = 0;
    for (int m = 0; m < 4; m++) mode_count[m] = 0;
    for (int r = 0; r < VRF_RD_PORTS; r++) begin
      expect_valid[r] = 1'b0;
      rd[r] = '0;
    end
    for (int p = 0; p < VRF_WR_PORTS; p++) wr[p] = '0;
    rst_n = 1'b0;
    for (int v = 0; v < NUM_VREGS; v++) model[v] = '0;

    repeat (3) cycle(1'b1);

    // every EG reads as zero after reset
    for (int e = 0; e < NUM_EGS; e += VRF_RD_PORTS) begin
      @(negedge clk);
      check_outputs();
      rst_n = 1'b1;
      for (int p = 0; p < VRF_WR_PORTS; p++) wr[p] = '0;
      for (int r = 0; r < VRF_RD_PORTS; r++) begin
        rd[r] = '0;
        rd[r].valid = (e + r) < NUM_EGS;
        rd[r].eg = EG_IDX_W'(e + r);
        expect_valid[r] = rd[r].valid;
        expect_data[r] = '0;
      end
    end

    for (int c = 0; c < CYCLES; c++) begin
      cycle((c % 5000) >= 4998);
    end
    @(negedge clk);
    check_outputs();

    for (int m = 0; m < 4; m++) begin
      if (mode_count[m] == 0) begin
        errors++;
        $display("ERROR write mode %0d never exercised", m);
      end
    end
    if (through_hits == 0) begin
      errors++;
      $display("ERROR no write-through read exercised");
    end
    $display(
        "vrf seed %0d: %0d reads checked, %0d write-through, writes full %0d narrow %0d mask %0d bits %0d, %0d errors",
        seed, reads_checked, through_hits, mode_count[0], mode_count[1], mode_count[2],
        mode_count[3], errors);
    $display("test-vrf: %s", errors == 0 ? "PASS" : "FAIL");
    if (errors != 0) $fatal(1, "test-vrf failed");
    $finish;
  end

endmodule
