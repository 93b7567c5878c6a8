// Decision list entry number step of a decided CU: the CU record, then its
// transform tree nodes in the order of the syntax stream.
module tpz_tree_tt
  import tpz_pkg::*;
(
    input  logic      [ 4:0]            step,
    input  logic      [ 3:0]            cu_x4,
    input  logic      [ 3:0]            cu_y4,
    input  logic      [ 2:0]            cu_log2,
    input  logic                        part_nxn,
    input  logic      [ 3:0]            split,
    input  logic      [15:0]            luma_cbf,
    input  logic      [ 1:0][     15:0] chroma_cbf,
    input  logic      [ 2:0]            split_count,
    input  logic      [ 3:0]            split_bits,
    input  logic      [ 3:0][ModeW-1:0] mode,
    input  logic      [ 2:0]            chroma_idx,
    output dl_entry_t                   entry,
    output logic                        last
);

  // A 64x64 CU has a root record above four 32x32 nodes, a smaller CU one node
  logic has_root;
  logic [2:0] node_log2;
  logic [2:0] node_depth;
  logic [3:0] node_split;
  logic [3:0] node_units;
  logic [1:0] root_cbf;

  assign has_root   = cu_log2 == 3'd6;
  assign node_log2  = has_root ? 3'd5 : cu_log2;
  assign node_depth = has_root ? 3'd1 : 3'd0;
  assign node_split = has_root ? split : {3'b000, split[0] || part_nxn};
  assign node_units = 4'd1 << (node_log2 - 3'd2);
  assign root_cbf   = {chroma_cbf[1] != '0, chroma_cbf[0] != '0};

  always_comb begin
    logic [5:0] start;
    logic [5:0] total;
    logic found;
    logic [1:0] node;
    logic [2:0] child;
    logic [1:0] node_cbf;
    logic [3:0] x4;
    logic [3:0] y4;
    logic [2:0] leaf_log2;

    entry = '0;
    entry.x4 = cu_x4;
    entry.y4 = cu_y4;

    // Which node or leaf this step is: child 4 stands for the node itself
    start = has_root ? 6'd2 : 6'd1;
    found = 1'b0;
    node = '0;
    child = 3'd4;
    for (int b = 0; b < 4; b++) begin
      if (b == 0 || has_root) begin
        logic [5:0] span;
        span = node_split[b] ? 6'd5 : 6'd1;
        if (!found && {1'b0, step} >= start && {1'b0, step} < start + span) begin
          found = 1'b1;
          node  = 2'(b);
          child = {1'b0, 2'({1'b0, step} - start - 6'd1)};
          if ({1'b0, step} == start) child = 3'd4;
        end
        start = start + span;
      end
    end
    total = start;
    last = {1'b0, step} == total - 6'd1;

    x4 = cu_x4 + (node[0] ? node_units : 4'd0);
    y4 = cu_y4 + (node[1] ? node_units : 4'd0);
    node_cbf[0] = chroma_cbf[0][{node, 2'b00}+:4] != '0 && (!has_root || root_cbf[0]);
    node_cbf[1] = chroma_cbf[1][{node, 2'b00}+:4] != '0 && (!has_root || root_cbf[1]);
    leaf_log2 = node_log2 - 3'd1;

    if (step == 5'd0) begin
      entry.kind = DlCu;
      entry.log2_size = cu_log2;
      entry.split_count = split_count;
      entry.split_bits = split_bits;
      entry.part_nxn = part_nxn;
      entry.luma_mode = mode;
      entry.chroma_idx = chroma_idx;
    end else if (has_root && step == 5'd1) begin
      entry.kind = DlTt;
      entry.log2_size = 3'd6;
      entry.cbf_cb_coded = 1'b1;
      entry.cbf_cb = root_cbf[0];
      entry.cbf_cr_coded = 1'b1;
      entry.cbf_cr = root_cbf[1];
    end else if (child == 3'd4) begin
      entry.kind = DlTt;
      entry.x4 = x4;
      entry.y4 = y4;
      entry.log2_size = node_log2;
      entry.trafo_depth = node_depth;
      entry.split_tu_coded = !part_nxn;
      entry.split_tu = !part_nxn && node_split[node];
      entry.cbf_cb_coded = !has_root || root_cbf[0];
      entry.cbf_cb = node_cbf[0];
      entry.cbf_cr_coded = !has_root || root_cbf[1];
      entry.cbf_cr = node_cbf[1];
      if (!node_split[node]) begin
        entry.cbf_luma_coded = 1'b1;
        entry.cbf_luma = luma_cbf[{node, 2'b00}];
        entry.chroma_here = 1'b1;
      end
    end else begin
      entry.kind = DlTt;
      entry.x4 = x4 + (child[0] ? node_units >> 1 : 4'd0);
      entry.y4 = y4 + (child[1] ? node_units >> 1 : 4'd0);
      entry.log2_size = leaf_log2;
      entry.trafo_depth = node_depth + 3'd1;
      entry.split_tu_coded = leaf_log2 > 3'd2;
      entry.cbf_cb_coded = leaf_log2 > 3'd2 && node_cbf[0];
      entry.cbf_cb = leaf_log2 > 3'd2 && chroma_cbf[0][{node, child[1:0]}];
      entry.cbf_cr_coded = leaf_log2 > 3'd2 && node_cbf[1];
      entry.cbf_cr = leaf_log2 > 3'd2 && chroma_cbf[1][{node, child[1:0]}];
      entry.cbf_luma_coded = 1'b1;
      entry.cbf_luma = luma_cbf[{node, child[1:0]}];
      entry.chroma_here = leaf_log2 > 3'd2 || child[1:0] == 2'd3;
    end
  end

endmodule
