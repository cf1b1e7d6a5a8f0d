module gal_node_chk
  import gal_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      node_sort_cand_valid,
    input gal_cand_set_t                             node_sort_cand,
    input logic                                      sort_eng_surv_valid,
    input logic                                      node_tree_x_valid,
    input logic           [ListMax-1:0][NodeMax-1:0] node_tree_x,
    input logic                                      node_crc_bits_valid,
    input gal_node_bits_t                            node_crc_bits,
    input gal_node_cmd_t                             cmd_q,
    input logic           [ListMax-1:0]              valid_q,
    input logic           [ListMax-1:0][    PmW-1:0] pm_q,
    input logic                                      prep_valid_q,
    input logic                                      issue_first
);

  function automatic logic [NodeMax-1:0] polar_transform(input logic [NodeMax-1:0] bits);
    logic [NodeMax-1:0] result;
    result = bits;
    for (int half = 1; half < NodeMax; half = half * 2) begin
      for (int k = 0; k < NodeMax; k++) begin
        if ((k & half) == 0) begin
          result[k] = result[k] ^ result[k+half];
        end
      end
    end
    return result;
  endfunction

  function automatic logic cands_legal(input gal_cand_set_t set, input logic [ListMax-1:0] live,
                                       input logic [ListMax-1:0][PmW-1:0] metric);
    for (int slot = 0; slot < ListMax; slot++) begin
      for (int j = 0; j < CandPerPath; j++) begin
        if (set.cand[CandPerPath*slot+j].valid) begin
          if (!live[slot] || set.cand[CandPerPath*slot+j].metric < metric[slot]) begin
            return 1'b0;
          end
        end
      end
    end
    return 1'b1;
  endfunction

  // information set of each class, from the class table of the specification
  function automatic logic [NodeMax-1:0] class_info(input gal_node_cmd_t cmd);
    logic [NodeMax-1:0] all;
    int size;
    size = (cmd.level > LogNW'(NodeLogMax)) ? NodeMax : (1 << cmd.level);
    all  = '0;
    for (int k = 0; k < NodeMax; k++) begin
      all[k] = k < size;
    end
    case (cmd.node_class)
      NODE_RATE1: return all;
      NODE_REP:   return NodeMax'(1) << (size - 1);
      NODE_SPC:   return all & ~NodeMax'(1);
      NODE_TYPE1: return NodeMax'(3) << (size - 2);
      NODE_TYPE2: return NodeMax'(7) << (size - 3);
      NODE_TYPE3: return all & ~NodeMax'(3);
      NODE_TYPE4: return all & ~NodeMax'(7);
      NODE_TYPE5: return NodeMax'(5'b11101) << (size - 5);
      default:    return '0;
    endcase
  endfunction

  function automatic logic bits_consistent(
      input gal_node_bits_t bits, input logic [ListMax-1:0][NodeMax-1:0] x,
      input logic [ListMax-1:0] live, input logic [NodeMax-1:0] info);
    if (bits.info_mask != info) begin
      return 1'b0;
    end
    for (int slot = 0; slot < ListMax; slot++) begin
      if (live[slot]) begin
        if ((bits.u[slot] & ~info) != '0) begin
          return 1'b0;
        end
        if (polar_transform(bits.u[slot]) != x[slot]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  logic step_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_open_q <= 1'b0;
    end else if (node_sort_cand_valid) begin
      step_open_q <= 1'b1;
    end else if (sort_eng_surv_valid) begin
      step_open_q <= 1'b0;
    end
  end

  // candidates come only from live paths and never lower a metric
  a_cand_legal :
  assert property (@(posedge clk) disable iff (!rst_n) node_sort_cand_valid |-> cands_legal(
      node_sort_cand, valid_q, pm_q
  ));
  a_cand_some :
  assert property (@(posedge clk) disable iff (!rst_n)
      node_sort_cand_valid |-> (node_sort_cand.cand[0].valid));

  // one list step in flight, and each step gets its survivors
  a_one_step :
  assert property (@(posedge clk) disable iff (!rst_n) node_sort_cand_valid |-> !step_open_q);
  a_step_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      node_sort_cand_valid |-> ##SortLatency sort_eng_surv_valid);

  // the rate-1 flip order reads the rank register, which loads in the cycle after a beat
  a_rank_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) issue_first |-> !prep_valid_q);

  // a node's bits follow its codeword by one cycle
  a_bits_follow_x :
  assert property (@(posedge clk) disable iff (!rst_n) node_tree_x_valid |=> node_crc_bits_valid);

  // every surviving path has zero frozen bits and re-encodes to its codeword
  a_bits_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) node_crc_bits_valid |-> bits_consistent(
      node_crc_bits, node_tree_x, valid_q, class_info(cmd_q)
  ))
  else $error("gal_node_chk: a survivor has a frozen bit set or a codeword that its u bits miss");

endmodule

// attached to every gal_node that is compiled with this file
bind gal_node gal_node_chk u_node_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .node_sort_cand_valid(node_sort_cand_valid),
    .node_sort_cand      (node_sort_cand),
    .sort_eng_surv_valid (sort_eng_surv_valid),
    .node_tree_x_valid   (node_tree_x_valid),
    .node_tree_x         (node_tree_x),
    .node_crc_bits_valid (node_crc_bits_valid),
    .node_crc_bits       (node_crc_bits),
    .cmd_q               (cmd_q),
    .valid_q             (valid_q),
    .pm_q                (pm_q),
    .prep_valid_q        (prep_valid_q),
    .issue_first         (issue_first)
);
