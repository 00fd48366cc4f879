// Pointer table checker

module ogc_dec_ptr_chk #(
    parameter MAX_L  = 8,
    parameter SLOT_W = 3,
    parameter LEVELS = 9
) (
    input wire                           clk,
    input wire                           rst_n,
    input wire                           init,
    input wire                           clone,
    input wire [       SLOT_W*MAX_L-1:0] clone_parent,
    input wire [              MAX_L-1:0] clone_live,
    input wire [             LEVELS-1:0] write,
    input wire [SLOT_W*MAX_L*LEVELS-1:0] ptr_reg
);

  // Wait for the first reset
  // The units take a registered copy of rst_n, which holds no known value
  // before the first clock edge, so nothing is checked until it has been low.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen || init);

  // Each write stores a tag of slot and write count, so a stale slot shows
  integer writes[0:LEVELS-1];
  integer slot_tag[0:(1<<SLOT_W)-1][0:LEVELS-1];
  integer own_tag[0:MAX_L-1][0:LEVELS-1];
  reg [MAX_L-1:0] live_shadow;
  reg fresh;
  integer p, t, parent;

  always @(posedge clk) begin
    if (!rst_n || init) begin
      live_shadow <= {{(MAX_L - 1) {1'b0}}, 1'b1};
      for (t = 0; t < LEVELS; t = t + 1) begin
        writes[t] <= 0;
        for (p = 0; p < MAX_L; p = p + 1) own_tag[p][t] <= -1;
      end
    end else if (clone) begin
      live_shadow <= clone_live;
      for (p = 0; p < MAX_L; p = p + 1) begin
        parent = clone_parent[p*SLOT_W+:SLOT_W];
        for (t = 0; t < LEVELS; t = t + 1) begin
          own_tag[p][t] <= clone_live[p] ? own_tag[parent][t] : -1;
        end
      end
    end else begin
      for (t = 0; t < LEVELS; t = t + 1) begin
        if (write[t]) begin
          writes[t] <= writes[t] + 1;
          for (p = 0; p < MAX_L; p = p + 1) begin
            slot_tag[p][t] <= (writes[t] + 1) * 8 + p;
            own_tag[p][t]  <= (writes[t] + 1) * 8 + p;
          end
        end
      end
    end
  end

  // Compare what every live path reads through its pointer with its own copy
  always @* begin
    fresh = 1'b1;
    for (p = 0; p < MAX_L; p = p + 1) begin
      for (t = 0; t < LEVELS; t = t + 1) begin
        if (live_shadow[p] && own_tag[p][t] >= 0 &&
            slot_tag[ptr_reg[(p*LEVELS+t)*SLOT_W+:SLOT_W]][t] != own_tag[p][t]) begin
          fresh = 1'b0;
        end
      end
    end
  end

  a_fresh_read :
  assert property (fresh);

  // A clone takes its parents from live paths and never meets a write
  a_clone_alone :
  assert property (clone |-> write == 0);
  a_one_level :
  assert property ($onehot0(write));

endmodule
