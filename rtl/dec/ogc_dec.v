// List decoder core

`include "ogc_defines.vh"

module ogc_dec #(
    parameter MAX_L       = 8,
    parameter ENABLE_SRCH = 1
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         dec_start,
    input  wire [     `OGC_LOG2N_W-1:0] dec_log2n,
    input  wire [                  1:0] dec_log2l,
    input  wire [         `OGC_K_W-1:0] dec_k,
    input  wire                         dec_crc11,
    input  wire [                  1:0] dec_npc,
    input  wire [     3*`OGC_POS_W-1:0] dec_pc_pos,
    input  wire                         dec_leaf,
    input  wire [`OGC_MASK_FLAGS_W-1:0] mask_flags,
    input  wire                         dec_abort,
    input  wire                         dec_dl,
    input  wire                         dec_full,
    input  wire [     `OGC_CRC24_W-1:0] dec_syn0,
    input  wire [                 63:0] dec_rnti,
    input  wire [                  3:0] dec_rmask,
    output wire [                  1:0] verdict_rnti,
    output wire [        `OGC_PM_W-1:0] verdict_metric,
    output wire                         verdict_early,
    output wire                         chan_rd_en,
    output wire [ `OGC_CHAN_ROW_AW-1:0] chan_rd_row,
    input  wire [  `OGC_CHAN_ROW_W-1:0] chan_rd_data,
    output wire                         mask_rd_en,
    output wire [     `OGC_MASK_AW-1:0] mask_rd_addr,
    input  wire [                 31:0] mask_rd_data,
    output wire                         dec_busy,
    output wire                         verdict_valid,
    output wire                         verdict_pass,
    output wire                         tb_valid,
    output wire [       `OGC_POS_W-1:0] tb_index,
    output wire                         tb_bit,
    output wire                         tb_done
);

  localparam SLOT_W = 3;
  localparam POS_W = `OGC_POS_W;
  localparam LOG2N_W = `OGC_LOG2N_W;
  localparam PEN_W = `OGC_NODE_PEN_W;
  localparam [1:0] NODE_REP = 2'd1;

  reg  [            LOG2N_W-1:0] log2n_reg;
  reg  [                    1:0] log2l_reg;
  reg  [           `OGC_K_W-1:0] k_reg;
  reg                            crc11_reg;
  reg  [                    1:0] npc_reg;
  reg  [            3*POS_W-1:0] pc_pos_reg;
  reg                            leaf_mode_reg;
  reg                            dl_reg;
  wire                           full;
  wire [                   63:0] rnti;
  wire [                    4:0] walk_avail;
  wire                           dl_stop;
  reg                            go_reg;
  reg                            busy_reg;

  wire                           iss_valid;
  wire                           iss_leaf;
  wire                           iss_g;
  wire [              MAX_L-1:0] leaf_psum;
  wire [            LOG2N_W-1:0] iss_level;
  wire [                    4:0] iss_chunk;
  wire                           rd_valid;
  wire [            LOG2N_W-1:0] rd_level;
  wire [                    4:0] rd_row;
  wire                           cmb_valid;
  wire [                    4:0] cmb_chunk;
  wire                           ex_valid;
  wire                           ex_leaf;
  wire                           ex_g;
  wire [            LOG2N_W-1:0] ex_level;
  wire [                    1:0] ex_leaf_kind;
  wire [              POS_W-1:0] ex_leaf_index;
  wire                           tree_done;
  wire [           16*MAX_L-1:0] psum_g;
  wire [   `OGC_LLR_W*MAX_L-1:0] leaf_llr;
  wire [              MAX_L-1:0] leaf_pcbit;
  wire [    `OGC_PM_W*MAX_L-1:0] pm;
  wire [              MAX_L-1:0] live;
  wire                           info_done;
  wire [       SLOT_W*MAX_L-1:0] info_parent;
  wire [              MAX_L-1:0] info_bit;
  wire [              MAX_L-1:0] info_live;
  wire                           ex_node;
  wire                           ex_node_first;
  wire [16*`OGC_LLR_W*MAX_L-1:0] ex_fg;
  wire [        PEN_W*MAX_L-1:0] nd_p0;
  wire [        PEN_W*MAX_L-1:0] nd_p1;
  wire                           nd_valid;
  wire                           nd_load;
  wire [                    1:0] nd_kind;
  wire                           nd_rep = (nd_kind == NODE_REP);
  wire                           nd_short = nd_valid && !nd_kind[1];
  wire [16*`OGC_LLR_W*MAX_L-1:0] node_llr;
  wire                           llr_hold;
  wire                           node_busy;
  wire                           node_active;
  wire                           rows_busy;
  wire                           rows_many;
  wire                           rows_pending;
  wire                           sp_valid;
  wire                           sp_zero;
  wire [        PEN_W*MAX_L-1:0] sp_keep;
  wire [        PEN_W*MAX_L-1:0] sp_flip;
  wire                           nc_valid;
  wire                           nc_spc;
  wire [           16*MAX_L-1:0] nc_code;
  wire [       SLOT_W*MAX_L-1:0] nc_entry;
  wire [            LOG2N_W-1:0] nd_level;
  wire [              POS_W-1:0] nd_index;

  wire                           accept = dec_start && !busy_reg;

  // Stop the walk when a downlink entry ends early, as on an abort
  wire                           halt = dec_abort || dl_stop;

  // Cancel an information leaf in flight on abort too, so no row lands after it
  wire                           prune_init = go_reg || halt;
  wire                           leaf_valid = ex_valid && ex_leaf;

  // Latch the codeword configuration
  always @(posedge clk) begin
    if (accept) begin
      log2n_reg     <= dec_log2n;
      log2l_reg     <= dec_log2l;
      k_reg         <= dec_k;
      crc11_reg     <= dec_crc11;
      npc_reg       <= dec_npc;
      pc_pos_reg    <= dec_pc_pos;
      leaf_mode_reg <= dec_leaf;
    end
  end

  // Latch the search fields, which exist only with the search built
  generate
    if (ENABLE_SRCH != 0) begin : g_search
      reg [63:0] rnti_reg;
      reg        full_reg;

      always @(posedge clk) begin
        if (accept) begin
          rnti_reg <= dec_rnti;
          full_reg <= dec_full;
        end
      end

      assign rnti = rnti_reg;
      assign full = full_reg;
    end else begin : g_no_search
      assign rnti = 64'd0;
      assign full = 1'b0;

      wire unused_search = &{1'b0, dec_full, dec_rnti};
    end
  endgenerate

  // Latch the mode, reset so that an idle decoder reads as uplink
  // Without the search the mode stays uplink, so the register is a constant.
  always @(posedge clk) begin
    if (!rst_n) dl_reg <= 1'b0;
    else if (accept) dl_reg <= dec_dl && (ENABLE_SRCH != 0);
  end

  // Start the walk one cycle after the configuration settles
  always @(posedge clk) begin
    if (!rst_n || dec_abort) begin
      go_reg   <= 1'b0;
      busy_reg <= 1'b0;
    end else begin
      go_reg <= accept;
      if (accept) busy_reg <= 1'b1;
      else if (tb_done || (dl_reg && verdict_valid && !verdict_pass)) busy_reg <= 1'b0;
    end
  end

  assign dec_busy = busy_reg;

  ogc_dec_sched #(
      .ENABLE_SRCH(ENABLE_SRCH)
  ) u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (go_reg),
      .abort        (halt),
      .log2n        (log2n_reg),
      .log2l        (log2l_reg),
      .npc          (npc_reg),
      .pc_pos       (pc_pos_reg),
      .leaf_mode    (leaf_mode_reg),
      .dl_mode      (dl_reg),
      .walk_avail   (walk_avail),
      .mask_flags   (mask_flags),
      .mask_rd_en   (mask_rd_en),
      .mask_rd_addr (mask_rd_addr),
      .mask_rd_data (mask_rd_data),
      .chan_rd_en   (chan_rd_en),
      .chan_rd_row  (chan_rd_row),
      .iss_valid    (iss_valid),
      .iss_leaf     (iss_leaf),
      .iss_g        (iss_g),
      .iss_level    (iss_level),
      .iss_chunk    (iss_chunk),
      .rd_valid     (rd_valid),
      .rd_level     (rd_level),
      .rd_row       (rd_row),
      .cmb_valid    (cmb_valid),
      .cmb_chunk    (cmb_chunk),
      .ex_valid     (ex_valid),
      .ex_leaf      (ex_leaf),
      .ex_g         (ex_g),
      .ex_level     (ex_level),
      .ex_leaf_kind (ex_leaf_kind),
      .ex_leaf_index(ex_leaf_index),
      .ex_node      (ex_node),
      .ex_node_first(ex_node_first),
      .nd_valid     (nd_valid),
      .nd_load      (nd_load),
      .nd_kind      (nd_kind),
      .nd_level     (nd_level),
      .nd_index     (nd_index),
      .node_busy    (node_busy),
      .node_active  (node_active),
      .rows_busy    (rows_busy),
      .rows_many    (rows_many),
      .rows_pending (rows_pending),
      .tree_done    (tree_done)
  );

  ogc_llr #(
      .MAX_L (MAX_L),
      .SLOT_W(SLOT_W)
  ) u_llr (
      .clk         (clk),
      .rst_n       (rst_n),
      .init        (go_reg),
      .log2n       (log2n_reg),
      .iss_valid   (iss_valid),
      .iss_leaf    (iss_leaf),
      .iss_g       (iss_g),
      .iss_level   (iss_level),
      .iss_chunk   (iss_chunk),
      .rd_valid    (rd_valid),
      .rd_level    (rd_level),
      .rd_row      (rd_row),
      .ex_valid    (ex_valid),
      .ex_leaf     (ex_leaf),
      .ex_g        (ex_g),
      .ex_level    (ex_level),
      .chan_rd_data(chan_rd_data),
      .psum_g      (psum_g),
      .leaf_psum   (leaf_psum),
      .clone       (info_done),
      .clone_parent(info_parent),
      .clone_live  (info_live),
      .leaf_llr    (leaf_llr),
      .ex_fg       (ex_fg)
  );

  ogc_dec_node #(
      .MAX_L(MAX_L)
  ) u_node (
      .clk          (clk),
      .rst_n        (rst_n),
      .ex_node      (ex_node),
      .ex_node_first(ex_node_first),
      .ex_level     (ex_level),
      .ex_fg        (ex_fg),
      .hold         (llr_hold),
      .node_llr     (node_llr),
      .nd_p0        (nd_p0),
      .nd_p1        (nd_p1)
  );

  ogc_dec_split #(
      .MAX_L (MAX_L),
      .SLOT_W(SLOT_W)
  ) u_split (
      .clk        (clk),
      .rst_n      (rst_n),
      .init       (prune_init),
      .log2l      (log2l_reg),
      .nd_load    (nd_load),
      .nd_valid   (nd_valid),
      .nd_kind    (nd_kind),
      .nd_level   (nd_level[2:0]),
      .node_llr   (node_llr),
      .info_done  (info_done),
      .info_parent(info_parent),
      .info_bit   (info_bit),
      .info_live  (info_live),
      .llr_hold   (llr_hold),
      .busy       (node_busy),
      .active     (node_active),
      .sp_valid   (sp_valid),
      .sp_zero    (sp_zero),
      .sp_keep    (sp_keep),
      .sp_flip    (sp_flip),
      .nc_valid   (nc_valid),
      .nc_spc     (nc_spc),
      .nc_code    (nc_code),
      .nc_entry   (nc_entry)
  );

  // Give the metric unit either a node step or one split of a rate-1 or SPC node
  wire                   step_valid = nd_short || sp_valid || sp_zero;
  wire                   step_rep = sp_valid || (nd_valid && nd_rep);
  wire                   step_own = sp_valid || sp_zero;
  wire [PEN_W*MAX_L-1:0] step_p0 = step_own ? sp_keep : nd_p0;
  wire [PEN_W*MAX_L-1:0] step_p1 = step_own ? sp_flip : nd_p1;


  ogc_prune #(
      .MAX_L (MAX_L),
      .SLOT_W(SLOT_W)
  ) u_prune (
      .clk        (clk),
      .rst_n      (rst_n),
      .init       (prune_init),
      .log2l      (log2l_reg),
      .leaf_valid (leaf_valid),
      .leaf_kind  (ex_leaf_kind),
      .leaf_llr   (leaf_llr),
      .leaf_pcbit (leaf_pcbit),
      .node_valid (step_valid),
      .node_rep   (step_rep),
      .node_p0    (step_p0),
      .node_p1    (step_p1),
      .pm         (pm),
      .live       (live),
      .info_done  (info_done),
      .info_parent(info_parent),
      .info_bit   (info_bit),
      .info_live  (info_live)
  );

  ogc_psum #(
      .MAX_L      (MAX_L),
      .SLOT_W     (SLOT_W),
      .ENABLE_SRCH(ENABLE_SRCH)
  ) u_psum (
      .clk          (clk),
      .rst_n        (rst_n),
      .init         (go_reg),
      .abort        (halt),
      .crc11        (crc11_reg),
      .k            (k_reg),
      .dl           (dl_reg),
      .dl_full      (full),
      .dl_load      (accept && dec_dl && (ENABLE_SRCH != 0)),
      .dl_syn0      (dec_syn0),
      .dl_rnti      (rnti),
      .dl_rmask     (dec_rmask),
      .walk_avail   (walk_avail),
      .dl_stop      (dl_stop),
      .ex_valid     (ex_valid),
      .ex_leaf      (ex_leaf),
      .ex_level     (ex_level),
      .ex_leaf_kind (ex_leaf_kind),
      .ex_leaf_index(ex_leaf_index),
      .node_valid   (nd_short),
      .node_rep     (nd_rep),
      .node_level   (nd_level),
      .node_index   (nd_index),
      .split_valid  (sp_valid),
      .nc_valid     (nc_valid),
      .nc_spc       (nc_spc),
      .nc_code      (nc_code),
      .nc_entry     (nc_entry),
      .rows_busy    (rows_busy),
      .rows_many    (rows_many),
      .rows_pending (rows_pending),
      .cmb_valid    (cmb_valid),
      .cmb_level    (iss_level),
      .cmb_chunk    (cmb_chunk),
      .psum_g       (psum_g),
      .leaf_psum    (leaf_psum),
      .leaf_pcbit   (leaf_pcbit),
      .info_done    (info_done),
      .info_parent  (info_parent),
      .info_bit     (info_bit),
      .info_live    (info_live),
      .tree_done    (tree_done),
      .pm           (pm),
      .live         (live),
      .verdict_valid(verdict_valid),
      .verdict_pass (verdict_pass),
      .verdict_rnti (verdict_rnti),
      .verdict_metric(verdict_metric),
      .verdict_early(verdict_early),
      .tb_valid     (tb_valid),
      .tb_index     (tb_index),
      .tb_bit       (tb_bit),
      .tb_done      (tb_done)
  );

endmodule
