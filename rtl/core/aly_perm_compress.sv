module aly_perm_compress
  import aly_pkg::*;
  import aly_perm_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_flush,
    input  logic                 i_valid,
    // each engine reads only the op fields of its own instructions
    /* verilator lint_off UNUSEDSIGNAL */
    input  eg_op_t               i_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [EG_W-1:0] i_opa,
    input  logic      [EG_W-1:0] i_opb,
    output logic                 o_push,
    output perm_out_t            o_out
);

  localparam int unsigned EG_BYTE_W = $clog2(EG_BYTES);

  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic                first;
    logic                last;
    sew_e                sew;
    logic [EG_IDX_W-1:0] base;
  } ctrl_t;

  // mask EGs, kept from the first two ops
  logic      [    MASK_EGS-1:0][EG_W-1:0] mask_r;
  logic      [    MASK_EGS-1:0][EG_W-1:0] mask_now;
  logic      [MAX_ELEMS_EG-1:0]           select;

  // compaction stage
  logic                                   s1_valid_r;
  ctrl_t                                  s1_ctrl_r;
  logic      [        EG_W-1:0]           s1_data_r;
  logic      [MAX_ELEMS_EG-1:0]           s1_select_r;
  logic      [        EG_W-1:0]           packed_bytes;
  logic      [  EG_COUNT_W-1:0]           packed_count;

  // merge stage
  logic                                   s2_valid_r;
  ctrl_t                                  s2_ctrl_r;
  logic      [        EG_W-1:0]           s2_packed_r;
  logic      [  EG_COUNT_W-1:0]           s2_count_r;
  logic      [        EG_W-1:0]           acc_r;
  logic      [  EG_COUNT_W-1:0]           acc_count_r;
  logic      [    SRC_EG_W-1:0]           out_eg_r;
  logic      [        EG_W-1:0]           acc_now;
  logic      [  EG_COUNT_W-1:0]           acc_count_now;
  logic      [    SRC_EG_W-1:0]           out_eg_now;
  logic      [      2*EG_W-1:0]           merged;
  logic      [    EG_COUNT_W:0]           total;
  logic      [  EG_COUNT_W-1:0]           elems;
  logic                                   full;
  logic      [        EG_W-1:0]           acc_nxt;
  logic      [  EG_COUNT_W-1:0]           acc_count_nxt;
  logic      [    SRC_EG_W-1:0]           out_eg_nxt;
  perm_out_t                              merge_out;
  logic                                   merge_push;

  // final partial EG, written in the slot kept free behind the last op
  logic                                   tail_valid_r;
  perm_out_t                              tail_r;

  function automatic logic [MAX_ELEMS_EG-1:0] first_elems(logic [EG_COUNT_W-1:0] count);
    return MAX_ELEMS_EG'(((MAX_ELEMS_EG + 1)'(1'b1) << count) - (MAX_ELEMS_EG + 1)'(1'b1));
  endfunction

  // selected elements of this op
  always_comb begin
    logic [VLEN-1:0] mask_bits;
    mask_now = mask_r;
    if (i_op.idx == OPI_W'(1'b0)) begin
      mask_now[0] = i_opb;
    end
    if (i_op.idx == OPI_W'(1'b1)) begin
      mask_now[1] = i_opb;
    end
    mask_bits = {mask_now[1], mask_now[0]};
    select = MAX_ELEMS_EG'(mask_bits >> (VL_W'(i_op.idx) << elems_log2(i_op.sew)));
    select = select & i_op.elem_en & first_elems(EG_COUNT_W'(1'b1) << elems_log2(i_op.sew));
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && (i_op.idx < OPI_W'(MASK_EGS))) begin
      mask_r[i_op.idx[0]] <= i_opb;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_ctrl_r <= '{
          tag: i_op.tag,
          first: i_op.first,
          last: i_op.last,
          sew: i_op.sew,
          base: i_op.dst.eg - EG_IDX_W'(i_op.idx)
      };
      s1_data_r <= i_opa;
      s1_select_r <= select;
    end
  end

  // Every selected element moves down by the count of unselected elements below it, one
  // binary digit per stage from the lowest, and two selected elements never meet in a stage.
  // The stages move bytes, by the count in bytes, so that only the counts depend on SEW.
  always_comb begin
    logic [    EG_BYTES-1:0][           7:0] data;
    logic [    EG_BYTES-1:0]                 live;
    logic [    EG_BYTES-1:0][ EG_BYTE_W-1:0] gap;
    logic [    EG_BYTES-1:0][           7:0] data_nxt;
    logic [    EG_BYTES-1:0]                 live_nxt;
    logic [    EG_BYTES-1:0][ EG_BYTE_W-1:0] gap_nxt;
    logic [MAX_ELEMS_EG-1:0][EG_COUNT_W-1:0] below;
    logic [MAX_ELEMS_EG-1:0][EG_COUNT_W-1:0] selected;

    // for a selected element the unselected count through it is the count below it
    below = count_through(~s1_select_r);
    selected = count_through(s1_select_r);
    packed_count = selected[MAX_ELEMS_EG-1];

    for (int unsigned o = 0; o < EG_BYTES; o++) begin
      logic [EG_ELEM_W-1:0] k;
      k = EG_ELEM_W'(o >> s1_ctrl_r.sew);
      data[o] = s1_data_r[o*8+:8];
      live[o] = s1_select_r[k];
      gap[o] = EG_BYTE_W'(below[k]) << s1_ctrl_r.sew;
    end

    for (int unsigned m = 0; m < EG_BYTE_W; m++) begin
      for (int unsigned o = 0; o < EG_BYTES; o++) begin
        int unsigned                 distance;
        logic                        from_above;
        logic        [EG_BYTE_W-1:0] above;
        distance   = 1 << m;
        above      = EG_BYTE_W'(o + distance);
        from_above = ((o + distance) < EG_BYTES) && live[above] && gap[above][m];
        if (from_above) begin
          data_nxt[o] = data[above];
          live_nxt[o] = 1'b1;
          gap_nxt[o]  = gap[above];
        end else begin
          data_nxt[o] = data[o];
          live_nxt[o] = live[o] && !gap[o][m];
          gap_nxt[o]  = gap[o];
        end
      end
      data = data_nxt;
      live = live_nxt;
      gap  = gap_nxt;
    end

    for (int unsigned o = 0; o < EG_BYTES; o++) begin
      packed_bytes[o*8+:8] = live[o] ? data[o] : 8'd0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_ctrl_r   <= s1_ctrl_r;
      s2_packed_r <= packed_bytes;
      s2_count_r  <= packed_count;
    end
  end

  // append to the partly filled destination EG
  assign acc_now = s2_ctrl_r.first ? '0 : acc_r;
  assign acc_count_now = s2_ctrl_r.first ? '0 : acc_count_r;
  assign out_eg_now = s2_ctrl_r.first ? '0 : out_eg_r;
  assign elems = EG_COUNT_W'(1'b1) << elems_log2(s2_ctrl_r.sew);
  assign merged = {{EG_W{1'b0}}, acc_now} |
                  ({{EG_W{1'b0}}, s2_packed_r} << ({acc_count_now, 3'd0} << s2_ctrl_r.sew));
  assign total = (EG_COUNT_W + 1)'(acc_count_now) + (EG_COUNT_W + 1)'(s2_count_r);
  assign full = total >= (EG_COUNT_W + 1)'(elems);

  always_comb begin
    if (full) begin
      acc_nxt = merged[2*EG_W-1:EG_W];
      acc_count_nxt = EG_COUNT_W'(total - (EG_COUNT_W + 1)'(elems));
      out_eg_nxt = out_eg_now + SRC_EG_W'(1'b1);
    end else begin
      acc_nxt = merged[EG_W-1:0];
      acc_count_nxt = EG_COUNT_W'(total);
      out_eg_nxt = out_eg_now;
    end
  end

  always_comb begin
    merge_out = '0;
    merge_out.wr = full;
    merge_out.done = s2_ctrl_r.last && (acc_count_nxt == '0);
    merge_out.tag = s2_ctrl_r.tag;
    merge_out.dst = '{
        eg: s2_ctrl_r.base + EG_IDX_W'(out_eg_now),
        mode: WM_FULL,
        half: 1'b0,
        midx: '0,
        eg_done: 1'b1
    };
    merge_out.sew = s2_ctrl_r.sew;
    merge_out.elem_en = '1;
    merge_out.data = merged[EG_W-1:0];
  end

  assign merge_push = s2_valid_r && (full || merge_out.done);

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      acc_r <= acc_nxt;
      acc_count_r <= acc_count_nxt;
      out_eg_r <= out_eg_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      tail_valid_r <= 1'b0;
    end else begin
      tail_valid_r <= s2_valid_r && s2_ctrl_r.last && (acc_count_nxt != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r && s2_ctrl_r.last) begin
      tail_r <= '0;
      tail_r.wr <= 1'b1;
      tail_r.done <= 1'b1;
      tail_r.tag <= s2_ctrl_r.tag;
      tail_r.dst <= '{
          eg: s2_ctrl_r.base + EG_IDX_W'(out_eg_nxt),
          mode: WM_FULL,
          half: 1'b0,
          midx: '0,
          eg_done: 1'b1
      };
      tail_r.sew <= s2_ctrl_r.sew;
      tail_r.elem_en <= first_elems(acc_count_nxt);
      tail_r.data <= acc_nxt;
    end
  end

  assign o_push = merge_push || tail_valid_r;
  assign o_out  = tail_valid_r ? tail_r : merge_out;

  // assertions
  a_tail_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_valid_r |-> !s2_valid_r);
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> (acc_count_now < elems) && (s2_count_r <= elems));
  a_out_in_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r && full |-> 32'(out_eg_now) < SRC_EGS);

endmodule
