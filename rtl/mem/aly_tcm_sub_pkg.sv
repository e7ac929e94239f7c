package aly_tcm_sub_pkg;
  import aly_pkg::*;

  localparam int unsigned OFF_W = TCM_AW;
  localparam int unsigned BYTE_W = 3;
  localparam int unsigned SEL_W = OFF_W - BYTE_W;
  localparam int unsigned DATA_W = SAXI_DATA_W;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned BEATS_W = 9;
  localparam int unsigned WRAP_W = 11;
  localparam int unsigned RFIFO_DEPTH = 4;
  localparam int unsigned RFIFO_PTR_W = 2;
  localparam int unsigned RFIFO_CNT_W = 3;
  localparam int unsigned INFLIGHT_W = 2;
  localparam int unsigned WAIT_W = 16;
  localparam int unsigned WBUF_DEPTH = 2;
  localparam int unsigned WBUF_W = DATA_W + STRB_W + 1;
  localparam int unsigned WBUF_CNT_W = $clog2(WBUF_DEPTH + 1);
  localparam int unsigned RBUF_DEPTH = 2;
  localparam int unsigned RBUF_W = SAXI_ID_W + DATA_W + 2 + 1;
  localparam int unsigned RBUF_CNT_W = $clog2(RBUF_DEPTH + 1);

  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_WRAP = 2'b10;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // sizes above the bus width are taken as 8 bytes
  function automatic logic [1:0] clamp_size(input logic [2:0] size);
    return size > 3'd3 ? 2'd3 : size[1:0];
  endfunction

  function automatic logic [WRAP_W-1:0] wrap_mask(input logic [7:0] len, input logic [1:0] size);
    return (WRAP_W'(len) << size) | ~(WRAP_W'('1) << size);
  endfunction

  function automatic logic [OFF_W-1:0] next_addr(input logic [OFF_W-1:0] addr,
                                                 input logic [1:0] size, input logic [1:0] burst,
                                                 input logic [WRAP_W-1:0] wrap);
    logic [OFF_W-1:0] low;
    logic [OFF_W-1:0] incr;
    logic [OFF_W-1:0] wrap_ext;
    low      = ~(OFF_W'('1) << size);
    incr     = (addr & ~low) + (low + OFF_W'(1'b1));
    wrap_ext = OFF_W'(wrap);
    if (burst == BURST_FIXED) begin
      return addr;
    end else if (burst == BURST_WRAP) begin
      return (addr & ~wrap_ext) | (incr & wrap_ext);
    end
    return incr;
  endfunction

  // byte lanes from the address to the end of its size container
  function automatic logic [STRB_W-1:0] lane_mask(input logic [BYTE_W-1:0] byte_sel,
                                                  input logic [1:0] size);
    logic [BYTE_W-1:0] last;
    logic [STRB_W-1:0] mask;
    last = byte_sel | ~(BYTE_W'('1) << size);
    for (int unsigned i = 0; i < STRB_W; i++) begin
      mask[i] = BYTE_W'(i) >= byte_sel && BYTE_W'(i) <= last;
    end
    return mask;
  endfunction

  function automatic logic in_range(input logic [PA_WIDTH-1:OFF_W] addr_high,
                                    input logic [PA_WIDTH-1:OFF_W] base_high);
    return addr_high == base_high;
  endfunction

  function automatic logic [DATA_W-1:0] merge(input logic [DATA_W-1:0] base,
                                              input logic [DATA_W-1:0] update,
                                              input logic [STRB_W-1:0] strb);
    logic [DATA_W-1:0] result;
    for (int unsigned i = 0; i < STRB_W; i++) begin
      result[8*i+:8] = strb[i] ? update[8*i+:8] : base[8*i+:8];
    end
    return result;
  endfunction

endpackage
