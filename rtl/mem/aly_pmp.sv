module aly_pmp
  import aly_pkg::*;
#(
    parameter int unsigned CHECKS = 4
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic [PMP_REGIONS-1:0][           7:0] i_pmp_cfg,
    input  logic [PMP_REGIONS-1:0][PMP_ADDR_W-1:0] i_pmp_addr,
    input  logic [            1:0]                 i_priv,
    input  logic                                   i_write,
    input  logic [     CHECKS-1:0][  PA_WIDTH-1:0] i_lo,
    input  logic [     CHECKS-1:0][  PA_WIDTH-1:0] i_hi,
    output logic [     CHECKS-1:0]                 o_pass
);

  localparam int unsigned BOUND_W = PMP_ADDR_W + 3;
  localparam int unsigned CFG_R = 0;
  localparam int unsigned CFG_W = 1;
  localparam int unsigned CFG_L = 7;
  localparam logic [1:0] A_OFF = 2'd0;
  localparam logic [1:0] A_TOR = 2'd1;
  localparam logic [1:0] A_NA4 = 2'd2;
  localparam logic [1:0] PRIV_M = 2'd3;

  // x + 1 with the carries from a log-depth prefix of ANDs, so the bounds of 57 bits settle in
  // a few gates instead of a ripple through every bit
  function automatic logic [BOUND_W-1:0] increment(input logic [BOUND_W-1:0] value);
    logic [BOUND_W-1:0] ones;
    ones = value;
    for (int unsigned span = 1; span < BOUND_W; span = span * 2) begin
      for (int i = BOUND_W - 1; i >= int'(span); i--) ones[i] = ones[i] & ones[i-int'(span)];
    end
    return value ^ {ones[BOUND_W-2:0], 1'b1};
  endfunction

  logic [PMP_REGIONS-1:0][   BOUND_W-1:0] base_nxt;
  logic [PMP_REGIONS-1:0][   BOUND_W-1:0] top_nxt;
  logic [PMP_REGIONS-1:0][   BOUND_W-1:0] base_r;
  logic [PMP_REGIONS-1:0][   BOUND_W-1:0] top_r;
  logic [PMP_REGIONS-1:0]                 on_r;
  logic [PMP_REGIONS-1:0]                 read_r;
  logic [PMP_REGIONS-1:0]                 write_r;
  logic [PMP_REGIONS-1:0]                 lock_r;
  logic                                   machine_r;

  // the mirror changes only while idle, so it is registered at the port and the bounds two
  // cycles later, and the adders never meet the port's input delay
  logic [PMP_REGIONS-1:0][           7:0] cfg_r;
  logic [PMP_REGIONS-1:0][PMP_ADDR_W-1:0] addr_r;
  logic [            1:0]                 priv_r;
  logic [PMP_REGIONS-1:0][   BOUND_W-1:0] mask_r;
  logic [PMP_REGIONS-1:0][           7:0] cfg_d_r;
  logic [PMP_REGIONS-1:0][PMP_ADDR_W-1:0] addr_d_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r  <= '0;
      addr_r <= '0;
      priv_r <= '0;
    end else begin
      cfg_r  <= i_pmp_cfg;
      addr_r <= i_pmp_addr;
      priv_r <= i_priv;
    end
  end

  // the NAPOT size mask takes a cycle of its own, so each bound needs one incrementer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r   <= '0;
      cfg_d_r  <= '0;
      addr_d_r <= '0;
    end else begin
      cfg_d_r  <= cfg_r;
      addr_d_r <= addr_r;
      for (int unsigned r = 0; r < PMP_REGIONS; r++) begin
        logic [BOUND_W-1:0] addr;
        addr = BOUND_W'(addr_r[r]);
        mask_r[r] <= addr ^ increment(addr);
        if (addr_r[r] == '1) mask_r[r] <= BOUND_W'({PMP_ADDR_W{1'b1}});
      end
    end
  end

  // region bounds
  always_comb begin
    for (int unsigned r = 0; r < PMP_REGIONS; r++) begin
      logic [BOUND_W-1:0] addr;
      logic [BOUND_W-1:0] mask;
      addr = BOUND_W'(addr_d_r[r]);
      mask = mask_r[r];
      case (cfg_d_r[r][4:3])
        A_TOR: begin
          base_nxt[r] = (r == 0) ? '0 : BOUND_W'(addr_d_r[(r==0)?0 : r-1]) << 2;
          top_nxt[r]  = addr << 2;
        end
        A_NA4: begin
          base_nxt[r] = addr << 2;
          top_nxt[r]  = increment(addr) << 2;
        end
        default: begin
          base_nxt[r] = (addr & ~mask) << 2;
          top_nxt[r]  = increment(addr | mask) << 2;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      on_r      <= '0;
      read_r    <= '0;
      write_r   <= '0;
      lock_r    <= '0;
      machine_r <= 1'b0;
      base_r    <= '0;
      top_r     <= '0;
    end else begin
      for (int unsigned r = 0; r < PMP_REGIONS; r++) begin
        on_r[r]    <= cfg_d_r[r][4:3] != A_OFF;
        read_r[r]  <= cfg_d_r[r][CFG_R];
        write_r[r] <= cfg_d_r[r][CFG_W];
        lock_r[r]  <= cfg_d_r[r][CFG_L];
      end
      machine_r <= priv_r == PRIV_M;
      base_r    <= base_nxt;
      top_r     <= top_nxt;
    end
  end

  // the lowest region touching any byte decides and must hold every byte
  always_comb begin
    for (int unsigned k = 0; k < CHECKS; k++) begin
      logic [BOUND_W-1:0] lo;
      logic [BOUND_W-1:0] hi;
      logic               found;
      logic               pass;
      lo    = BOUND_W'(i_lo[k]);
      hi    = BOUND_W'(i_hi[k]);
      found = 1'b0;
      pass  = machine_r;
      for (int unsigned r = 0; r < PMP_REGIONS; r++) begin
        logic touch;
        logic holds;
        logic grant;
        touch = on_r[r] && (lo < top_r[r]) && (hi >= base_r[r]);
        holds = (lo >= base_r[r]) && (hi < top_r[r]);
        grant = (i_write ? write_r[r] : read_r[r]) || (machine_r && !lock_r[r]);
        if (touch && !found) begin
          found = 1'b1;
          pass  = holds && grant;
        end
      end
      o_pass[k] = pass;
    end
  end

endmodule
