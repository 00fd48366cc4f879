// Simplified-node cover points

`include "ogc_defines.vh"

module ogc_cover_node #(
    parameter MAX_L = 8
) (
    input wire                                 clk,
    input wire                                 rst_n,
    input wire                                 dec_start,
    input wire                                 dec_leaf,
    input wire [                          1:0] log2l_reg,
    input wire [                    MAX_L-1:0] live,
    input wire [           `OGC_PM_W*MAX_L-1:0] pm,
    input wire                                 leaf_valid,
    input wire                                 nd_valid,
    input wire                                 nd_rep,
    input wire [                          3:0] nd_level,
    input wire [                          9:0] nd_index,
    input wire [`OGC_NODE_PEN_W*MAX_L-1:0] nd_p0,
    input wire [`OGC_NODE_PEN_W*MAX_L-1:0] nd_p1
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam PM_W = `OGC_PM_W;
  localparam PEN_W = `OGC_NODE_PEN_W;
  localparam SUM_W = PEN_W + 2;
  localparam [SUM_W-1:0] PM_MAX = `OGC_PM_MAX;

  // Shadow the pending normalization M of the decoder specification
  reg [PM_W-1:0] norm_reg;
  reg [PM_W-1:0] live_min;
  integer min_slot;

  always @(*) begin
    live_min = {PM_W{1'b1}};
    for (min_slot = 0; min_slot < MAX_L; min_slot = min_slot + 1)
      if (live[min_slot] && pm[min_slot*PM_W+:PM_W] < live_min) live_min = pm[min_slot*PM_W+:PM_W];
  end

  always @(posedge clk) begin
    if (!rst_n || dec_start) norm_reg <= {PM_W{1'b0}};
    else if (leaf_valid || nd_valid) norm_reg <= live_min - norm_reg;
  end

  // Form both candidate metrics of every live slot below L before the clamp
  reg [SUM_W-1:0] base;
  reg [SUM_W-1:0] metric0;
  reg [SUM_W-1:0] metric1;
  reg tie_any;
  reg both_saturated_any;
  reg zero_saturates_any;
  integer slot;

  always @(*) begin
    tie_any = 1'b0;
    both_saturated_any = 1'b0;
    zero_saturates_any = 1'b0;
    for (slot = 0; slot < MAX_L; slot = slot + 1) begin
      base    = {{(SUM_W - PM_W) {1'b0}}, pm[slot*PM_W+:PM_W]} - {{(SUM_W - PM_W) {1'b0}}, norm_reg};
      metric0 = base + {2'b00, nd_p0[slot*PEN_W+:PEN_W]};
      metric1 = base + {2'b00, nd_p1[slot*PEN_W+:PEN_W]};
      if (live[slot] && slot < (1 << log2l_reg)) begin
        if (nd_p0[slot*PEN_W+:PEN_W] == nd_p1[slot*PEN_W+:PEN_W]) tie_any = 1'b1;
        if (metric0 >= PM_MAX && metric1 >= PM_MAX) both_saturated_any = 1'b1;
        if (base < PM_MAX && metric0 >= PM_MAX && nd_p0[slot*PEN_W+:PEN_W] != 0) zero_saturates_any = 1'b1;
      end
    end
  end

  // Check the shadow against the metrics that a rate-0 node writes, so that
  // the saturation points below mean what they say
  reg [PM_W*MAX_L-1:0] rate0_expect;
  reg [PM_W*MAX_L-1:0] rate0_expect_reg;
  reg [MAX_L-1:0] rate0_live_reg;
  reg rate0_check_reg;
  reg [SUM_W-1:0] rate0_metric;
  integer rate0_slot;

  always @(*) begin
    for (rate0_slot = 0; rate0_slot < MAX_L; rate0_slot = rate0_slot + 1) begin
      rate0_metric = {{(SUM_W - PM_W) {1'b0}}, pm[rate0_slot*PM_W+:PM_W]} - {{(SUM_W - PM_W) {1'b0}}, norm_reg}
                     + {2'b00, nd_p0[rate0_slot*PEN_W+:PEN_W]};
      rate0_expect[rate0_slot*PM_W+:PM_W] = rate0_metric >= PM_MAX ? PM_MAX[PM_W-1:0] : rate0_metric[PM_W-1:0];
    end
  end

  always @(posedge clk) begin
    rate0_check_reg  <= rst_n && nd_valid && !nd_rep;
    rate0_expect_reg <= rate0_expect;
    rate0_live_reg   <= live;
  end

  a_node_rate0_metric :
  assert property (rate0_check_reg |-> (live == rate0_live_reg) &&
                   ((pm ^ rate0_expect_reg) & live_bits(live)) == 0);

  function automatic [PM_W*MAX_L-1:0] live_bits(input [MAX_L-1:0] mask);
    integer index;
    for (index = 0; index < MAX_L; index = index + 1) live_bits[index*PM_W+:PM_W] = {PM_W{mask[index]}};
  endfunction

  // Node kinds by level, list size and side
  wire rate0_step = nd_valid && !nd_rep;
  wire rep_step = nd_valid && nd_rep;
  wire left_step = nd_valid && !nd_index[nd_level];

  covergroup cg_node_rate0 @(posedge clk iff (rst_n && rate0_step));
    cp_node_rate0_level: coverpoint nd_level {
      bins t1 = {1}; bins t2 = {2}; bins t3 = {3}; bins t4 = {4}; bins t5 = {5};
      bins t6 = {6}; bins t7 = {7}; bins t8 = {8}; bins t9 = {9};
    }
    cp_node_rate0_list: coverpoint log2l_reg {bins l1 = {0}; bins l2 = {1}; bins l4 = {2}; bins l8 = {3};}
  endgroup

  covergroup cg_node_rep @(posedge clk iff (rst_n && rep_step));
    cp_node_rep_level: coverpoint nd_level {
      bins t1 = {1}; bins t2 = {2}; bins t3 = {3}; bins t4 = {4}; bins t5 = {5};
      bins t6 = {6}; bins t7 = {7}; bins t8 = {8}; bins t9 = {9};
    }
    cp_node_rep_list: coverpoint log2l_reg {bins l1 = {0}; bins l2 = {1}; bins l4 = {2}; bins l8 = {3};}
  endgroup

  covergroup cg_node_left @(posedge clk iff (rst_n && left_step));
    cp_node_left_level: coverpoint nd_level {bins t5 = {5}; bins t6 = {6}; bins t7 = {7}; bins t8 = {8}; bins t9 = {9};}
  endgroup

  cg_node_rate0 cg_node_rate0_inst = new;
  cg_node_rep cg_node_rep_inst = new;
  cg_node_left cg_node_left_inst = new;

  // Penalties and metrics of a node step
  cp_node_rep_tie: cover property (rep_step && tie_any);
  cp_node_rep_both_saturate: cover property (rep_step && both_saturated_any);
  cp_node_rate0_saturate: cover property (rate0_step && zero_saturates_any);

  // A decode with LEAF
  cp_node_leaf_job: cover property (dec_start && dec_leaf);

endmodule

bind ogc_dec ogc_cover_node #(
    .MAX_L(MAX_L)
) u_cover_node (
    .*
);
