module gal_node
  import gal_pkg::*;
#(
    parameter logic [8:0] ClassEnable = ConsClassEnable
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                tree_node_start,
    input  gal_node_cmd_t                                       tree_node_cmd,
    input  logic                                                tree_node_go,
    input  logic                                                tree_node_flush,
    input  logic                                                tree_node_llr_valid,
    input  logic                                                tree_node_llr_first,
    input  logic                                                tree_node_llr_last,
    input  logic           [ListMax-1:0][FgWidth-1:0][LlrW-1:0] tree_node_llr,
    output logic                                                node_sort_cand_valid,
    output gal_cand_set_t                                       node_sort_cand,
    input  logic                                                sort_eng_surv_valid,
    // min_metric is for gal_crc
    // verilator lint_off UNUSEDSIGNAL
    input  gal_survivors_t                                      sort_eng_surv,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                                node_crc_bits_valid,
    output gal_node_bits_t                                      node_crc_bits,
    output logic                                                node_crc_rel_valid,
    output gal_node_rel_t                                       node_crc_rel,
    output logic                                                node_tree_x_valid,
    output logic           [ListMax-1:0][NodeMax-1:0]           node_tree_x,
    output logic                                                node_tree_bits_valid,
    output logic                                                node_tree_busy
);

  localparam int unsigned MagW = LlrW - 1;
  localparam int unsigned SumW = MagW + FgLogWidth;
  localparam int unsigned FlipMax = (ListMax > 1) ? ListMax - 1 : 1;
  localparam int unsigned FlipNext = (FlipMax > 1) ? 1 : 0;
  localparam int unsigned StepW = $clog2(4 * ListMax);
  localparam int unsigned SpcLanes = 4;
  localparam int unsigned LaneMax = 8;
  localparam int unsigned LaneSumW = LlrW + 2;
  localparam int unsigned MetricW = LlrW + NodeLogMax;
  localparam int unsigned RepCountW = $clog2(CandPerPath + 1);
  localparam logic [8:0] RepClasses = 9'h134;
  localparam logic [8:0] SpcClasses = 9'h0c8;

  typedef enum logic [2:0] {
    NODE_IDLE,
    NODE_PREP,
    NODE_WAIT,
    NODE_NEXT,
    NODE_OUT
  } node_state_e;

  function automatic logic [PmW-1:0] pm_add(input logic [PmW-1:0] metric,
                                            input logic [SumW:0] increment);
    logic [SumW+1:0] sum;
    sum = (SumW + 2)'(metric) + (SumW + 2)'(increment);
    return (sum > (SumW + 2)'(PmMaxVal)) ? PmW'(PmMaxVal) : sum[PmW-1:0];
  endfunction

  // in place, so the same butterflies turn a codeword into its u bits
  function automatic logic [NodeMax-1:0] polar_transform(input logic [NodeMax-1:0] bits);
    logic [NodeMax-1:0] result;
    result = bits;
    for (int stage = 0; stage < NodeLogMax; stage++) begin
      for (int k = 0; k < NodeMax; k++) begin
        if ((k & (1 << stage)) == 0) begin
          result[k] = result[k] ^ result[k+(1<<stage)];
        end
      end
    end
    return result;
  endfunction

  node_state_e state_q;
  gal_node_cmd_t cmd_q;
  logic [NodeMax-1:0] size_mask;
  logic [StepW-1:0] step_q;
  logic [StepW-1:0] step_total;
  logic list_multi;
  logic class_rate1;
  logic class_rep;
  logic class_spc;
  logic [2:0] period_mask;
  logic [1:0] spc_lane_log2;
  logic [StepW-1:0] spc_lane_steps;

  always_comb begin
    size_mask = '0;
    for (int k = 0; k < NodeMax; k++) begin
      size_mask[k] = (cmd_q.level > LogNW'(NodeLogMax)) || (k < (1 << cmd_q.level));
    end
  end

  // rate-1 takes max(1, min(L-1, S)) steps
  assign class_rate1 = cmd_q.node_class == NODE_RATE1;
  assign class_rep   = ((ClassEnable & RepClasses) != '0) && RepClasses[cmd_q.node_class];
  assign class_spc   = ((ClassEnable & SpcClasses) != '0) && SpcClasses[cmd_q.node_class];

  // repetition period of the repetition classes
  always_comb begin
    case (cmd_q.node_class)
      NODE_TYPE1: period_mask = 3'h1;
      NODE_TYPE2: period_mask = 3'h3;
      NODE_TYPE5: period_mask = 3'h7;
      default: period_mask = 3'h0;
    endcase
  end
  assign list_multi = cmd_q.list_log2 != '0;

  // a parity class takes max(1, min(L-1, S/P-1)) steps on each of its P lanes
  always_comb begin
    case (cmd_q.node_class)
      NODE_TYPE3: spc_lane_log2 = 2'd1;
      NODE_TYPE4: spc_lane_log2 = 2'd2;
      default: spc_lane_log2 = 2'd0;
    endcase
    spc_lane_steps = StepW'(1);
    if (list_multi) begin
      spc_lane_steps = StepW'((1 << cmd_q.list_log2) - 1);
      if (((1 << cmd_q.level) >> spc_lane_log2) - 1 < (1 << cmd_q.list_log2) - 1) begin
        spc_lane_steps = StepW'(((1 << cmd_q.level) >> spc_lane_log2) - 1);
      end
    end
  end

  always_comb begin
    step_total = StepW'(1);
    if (class_spc) begin
      step_total = spc_lane_steps << spc_lane_log2;
    end else if (class_rate1 && list_multi) begin
      step_total = StepW'((1 << cmd_q.list_log2) - 1);
      if (cmd_q.level < LogNW'(3) && (1 << cmd_q.level) < ((1 << cmd_q.list_log2) - 1)) begin
        step_total = StepW'(1 << cmd_q.level);
      end
    end
  end

  // stage a, one per path

  logic prep_valid_q;
  logic prep_last_q;
  logic sum_valid_q;
  logic sum_last_q;
  logic sum_done_q;
  logic rank_wait_q;

  logic [ListMax-1:0][NodeMax-1:0][MagW-1:0] prep_mag;
  logic [ListMax-1:0][NodeMax-1:0] prep_hard;
  logic [ListMax-1:0][NodeMax-1:0][NodeLogMax-1:0] prep_rank_q;
  // unregistered ranks feed only the parity classes
  // verilator lint_off UNUSEDSIGNAL
  logic [ListMax-1:0][NodeMax-1:0][NodeLogMax-1:0] prep_rank;
  logic [ListMax-1:0][NodeMax-1:0][NodeLogMax-1:0] prep_rank2;
  logic [ListMax-1:0][NodeMax-1:0][NodeLogMax-1:0] prep_rank4;
  // verilator lint_on UNUSEDSIGNAL
  logic [ListMax-1:0][SpcLanes-1:0][NodeLogMax-1:0] spc_least_pos;
  logic [ListMax-1:0][SpcLanes-1:0][MagW-1:0] spc_least_mag;
  logic [ListMax-1:0][SpcLanes-1:0] spc_least_hard;
  logic [ListMax-1:0][SpcLanes-1:0][FlipMax-1:0][NodeLogMax-1:0] spc_flip_pos;
  logic [ListMax-1:0][SpcLanes-1:0][FlipMax-1:0][MagW-1:0] spc_flip_mag;
  logic [ListMax-1:0][CandPerPath-1:0][NodeMax-1:0] spc_word;
  logic [ListMax-1:0][CandPerPath-1:0][MetricW-1:0] spc_metric;
  logic [ListMax-1:0][RepCountW-1:0] spc_count;
  logic [ListMax-1:0][NodeMax-1:0] prep_least_q;
  logic [ListMax-1:0][SumW-1:0] prep_neg_sum;
  logic [ListMax-1:0][SumW-1:0] prep_mag_sum;
  // lane sums feed only the repetition classes
  // verilator lint_off UNUSEDSIGNAL
  logic [ListMax-1:0][LaneMax-1:0][LaneSumW-1:0] prep_lane_zero;
  logic [ListMax-1:0][LaneMax-1:0][LaneSumW-1:0] prep_lane_one;
  // verilator lint_on UNUSEDSIGNAL
  logic [ListMax-1:0][CandPerPath-1:0][LaneMax-1:0] rep_word;
  logic [ListMax-1:0][CandPerPath-1:0][MetricW-1:0] rep_metric;
  logic [ListMax-1:0][RepCountW-1:0] rep_count;
  logic [ListMax-1:0][FlipMax-1:0][NodeLogMax-1:0] rate1_flip_pos;
  logic [ListMax-1:0][FlipMax-1:0][MagW-1:0] rate1_flip_mag;
  logic [ListMax-1:0][MagW-1:0] rate1_least_mag;
  logic beat_accept;

  assign beat_accept = tree_node_llr_valid && !tree_node_flush;

  for (genvar path = 0; path < ListMax; path++) begin : g_path
    gal_node_prep u_prep (
        .clk           (clk),
        .beat_valid    (beat_accept),
        .second_load   (prep_valid_q),
        .beat_llr      (tree_node_llr[path]),
        .level         (tree_node_cmd.level),
        .prep_mag      (prep_mag[path]),
        .prep_hard     (prep_hard[path]),
        .prep_rank     (prep_rank[path]),
        .prep_rank2    (prep_rank2[path]),
        .prep_rank4    (prep_rank4[path]),
        .prep_rank_q   (prep_rank_q[path]),
        .prep_least_q  (prep_least_q[path]),
        .prep_neg_sum  (prep_neg_sum[path]),
        .prep_mag_sum  (prep_mag_sum[path]),
        .prep_lane_zero(prep_lane_zero[path]),
        .prep_lane_one (prep_lane_one[path])
    );

    if ((ClassEnable & RepClasses) != '0) begin : g_rep
      gal_node_rep #(
          .ClassEnable(ClassEnable)
      ) u_rep (
          .clk       (clk),
          .load      (prep_valid_q && prep_last_q),
          .load_rank (rank_wait_q),
          .node_class(cmd_q.node_class),
          .list_multi(list_multi),
          .lane_zero (prep_lane_zero[path]),
          .lane_one  (prep_lane_one[path]),
          .rep_word  (rep_word[path]),
          .rep_metric(rep_metric[path]),
          .rep_count (rep_count[path])
      );
    end else begin : g_no_rep
      assign rep_word[path]   = '0;
      assign rep_metric[path] = '0;
      assign rep_count[path]  = '0;
    end

    if ((ClassEnable & SpcClasses) != '0) begin : g_spc
      gal_node_spc u_spc (
          .clk           (clk),
          .load          (prep_valid_q && prep_last_q),
          .load_word     (rank_wait_q),
          .node_class    (cmd_q.node_class),
          .level         (cmd_q.level),
          .list_multi    (list_multi),
          .prep_mag      (prep_mag[path]),
          .prep_hard     (prep_hard[path]),
          .prep_rank     (prep_rank[path]),
          .prep_rank2    (prep_rank2[path]),
          .prep_rank4    (prep_rank4[path]),
          .spc_least_pos (spc_least_pos[path]),
          .spc_least_mag (spc_least_mag[path]),
          .spc_least_hard(spc_least_hard[path]),
          .spc_flip_pos  (spc_flip_pos[path]),
          .spc_flip_mag  (spc_flip_mag[path]),
          .spc_word      (spc_word[path]),
          .spc_metric    (spc_metric[path]),
          .spc_count     (spc_count[path])
      );
    end else begin : g_no_spc
      assign spc_least_pos[path] = '0;
      assign spc_least_mag[path] = '0;
      assign spc_least_hard[path] = '0;
      assign spc_flip_pos[path] = '0;
      assign spc_flip_mag[path] = '0;
      assign spc_word[path] = '0;
      assign spc_metric[path] = '0;
      assign spc_count[path] = '0;
    end

    gal_node_rate1 u_rate1 (
        .prep_mag  (prep_mag[path]),
        .prep_rank (prep_rank_q[path]),
        .prep_least(prep_least_q[path]),
        .level     (cmd_q.level),
        .flip_pos  (rate1_flip_pos[path]),
        .flip_mag  (rate1_flip_mag[path]),
        .least_mag (rate1_least_mag[path])
    );
  end

  // beat tracking

  logic ready_q;
  logic prep_done;
  logic issue_first;

  // The LLR sums take one cycle after stage a, and the repetition and parity classes rank
  // their codewords in the two cycles after it.
  assign prep_done   = sum_done_q || ready_q;
  assign issue_first = (state_q == NODE_PREP) && prep_done && tree_node_go && !tree_node_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_valid_q <= 1'b0;
      prep_last_q <= 1'b0;
      sum_valid_q <= 1'b0;
      sum_last_q <= 1'b0;
      sum_done_q <= 1'b0;
      rank_wait_q <= 1'b0;
      cmd_q <= '0;
    end else begin
      prep_valid_q <= beat_accept;
      sum_valid_q  <= prep_valid_q;
      sum_done_q   <= prep_valid_q && prep_last_q && !class_rep && !class_spc && !tree_node_flush;
      rank_wait_q  <= prep_valid_q && prep_last_q && (class_rep || class_spc) && !tree_node_flush;
      if (beat_accept) begin
        prep_last_q <= tree_node_llr_last;
      end
      if (prep_valid_q) begin
        sum_last_q <= prep_last_q;
      end
      if (beat_accept && tree_node_llr_first) begin
        cmd_q <= tree_node_cmd;
      end
    end
  end

  // path state

  logic [ListMax-1:0] valid_q;
  logic [ListMax-1:0][PmW-1:0] pm_q;
  logic [ListMax-1:0][NodeMax-1:0] x_q;
  logic [ListMax-1:0][FlipMax-1:0][NodeLogMax-1:0] flip_pos_q;
  logic [ListMax-1:0][FlipMax-1:0][MagW-1:0] flip_mag_q;
  logic [ListMax-1:0][SumW:0] acc_q;
  logic [ListMax-1:0][CandPerPath-1:0][LaneMax-1:0] cand_word_q;
  logic x_out_q;

  // parity classes: flip lists stay with the slot that entered the node, and
  // each slot follows the origin of its ancestry
  logic [ListMax-1:0][ListIdxW-1:0] origin_q;
  logic [ListMax-1:0][SpcLanes-1:0][NodeLogMax-1:0] tab_least_pos_q;
  logic [ListMax-1:0][SpcLanes-1:0][MagW-1:0] tab_least_mag_q;
  logic [ListMax-1:0][SpcLanes-1:0] tab_least_hard_q;
  logic [ListMax-1:0][SpcLanes-1:0][FlipMax-1:0][NodeLogMax-1:0] tab_flip_pos_q;
  logic [ListMax-1:0][SpcLanes-1:0][FlipMax-1:0][MagW-1:0] tab_flip_mag_q;
  logic [ListMax-1:0][CandPerPath-1:0][NodeMax-1:0] tab_word_q;
  logic [ListMax-1:0][NodeMax-1:0] tab_flip_q;
  logic [1:0] spc_lane_q;
  logic [2:0] spc_entry_q;
  logic issue_late;
  logic [ListMax-1:0][NodeMax-1:0] spc_flip;
  logic [ListMax-1:0][SumW:0] spc_increment;

  logic [ListMax-1:0][ListIdxW-1:0] parent;
  logic [ListMax-1:0] flipped;
  logic [ListMax-1:0][1:0] cand_number;
  logic surv_step;
  logic issue_next;

  always_comb begin
    for (int slot = 0; slot < ListMax; slot++) begin
      parent[slot] = sort_eng_surv.source[slot][CandIdxW-1-:ListIdxW];
      cand_number[slot] = sort_eng_surv.source[slot][1:0];
      flipped[slot] = cand_number[slot] == 2'd1;
    end
  end

  assign surv_step  = sort_eng_surv_valid && (state_q == NODE_WAIT);
  assign issue_next = surv_step && !sort_eng_surv.node_last && !tree_node_flush && !class_spc;
  assign issue_late = (state_q == NODE_NEXT) && !tree_node_flush;

  // next pair flip of each origin, and its increment on each slot's codeword
  always_comb begin
    for (int o = 0; o < ListMax; o++) begin
      spc_flip[o] = '0;
      spc_flip[o][tab_flip_pos_q[o][spc_lane_q][spc_entry_q]] = 1'b1;
      spc_flip[o][tab_least_pos_q[o][spc_lane_q]] = 1'b1;
    end
    for (int slot = 0; slot < ListMax; slot++) begin
      logic [MagW-1:0] flip_mag;
      logic [MagW-1:0] least_mag;
      logic agrees;
      flip_mag = tab_flip_mag_q[origin_q[slot]][spc_lane_q][spc_entry_q];
      least_mag = tab_least_mag_q[origin_q[slot]][spc_lane_q];
      agrees = x_q[slot][tab_least_pos_q[origin_q[slot]][spc_lane_q]]
          == tab_least_hard_q[origin_q[slot]][spc_lane_q];
      spc_increment[slot] = agrees ? (SumW + 1)'(flip_mag) + (SumW + 1)'(least_mag)
          : (SumW + 1)'(flip_mag) - (SumW + 1)'(least_mag);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= NODE_IDLE;
      ready_q <= 1'b0;
      step_q <= '0;
      spc_lane_q <= '0;
      spc_entry_q <= '0;
      valid_q <= '0;
      pm_q <= '0;
      acc_q <= '0;
      x_out_q <= 1'b0;
    end else begin
      x_out_q <= 1'b0;

      // rate-0 nodes above the f/g width arrive in several beats
      if (sum_valid_q && !sum_last_q) begin
        for (int slot = 0; slot < ListMax; slot++) begin
          acc_q[slot] <= (SumW + 1)'(pm_add(PmW'(acc_q[slot]), (SumW + 1)'(prep_neg_sum[slot])));
        end
      end

      case (state_q)
        NODE_IDLE, NODE_PREP: begin
          if (beat_accept && tree_node_llr_first) begin
            state_q <= NODE_PREP;
            ready_q <= 1'b0;
            acc_q   <= '0;
          end else if (state_q == NODE_PREP && tree_node_flush) begin
            state_q <= NODE_IDLE;
            ready_q <= 1'b0;
          end else if (issue_first) begin
            state_q <= NODE_WAIT;
            ready_q <= 1'b0;
            step_q <= '0;
            spc_lane_q <= '0;
            spc_entry_q <= '0;
          end else if (prep_done || rank_wait_q) begin
            ready_q <= 1'b1;
          end
        end

        NODE_WAIT: begin
          if (sort_eng_surv_valid) begin
            valid_q <= sort_eng_surv.valid;
            pm_q <= sort_eng_surv.metric;
            step_q <= step_q + StepW'(1);
            if (spc_entry_q + 3'd1 == 3'(spc_lane_steps)) begin
              spc_entry_q <= '0;
              spc_lane_q  <= spc_lane_q + 2'd1;
            end else begin
              spc_entry_q <= spc_entry_q + 3'd1;
            end
            if (sort_eng_surv.node_last) begin
              state_q <= NODE_OUT;
              x_out_q <= 1'b1;
            end else if (tree_node_flush) begin
              state_q <= NODE_IDLE;
            end else if (class_spc) begin
              state_q <= NODE_NEXT;
            end
          end
        end

        NODE_NEXT: begin
          state_q <= tree_node_flush ? NODE_IDLE : NODE_WAIT;
        end

        NODE_OUT: begin
          state_q <= NODE_IDLE;
        end

        default: state_q <= NODE_IDLE;
      endcase

      if (tree_node_start) begin
        state_q <= NODE_IDLE;
        ready_q <= 1'b0;
        valid_q <= ListMax'(1);
        pm_q <= '0;
      end
    end
  end

  // working codeword and flip order, copied from the parent slot
  always_ff @(posedge clk) begin
    if (issue_first) begin
      for (int slot = 0; slot < ListMax; slot++) begin
        x_q[slot] <= class_rate1 ? (prep_hard[slot] & size_mask) : '0;
        flip_pos_q[slot] <= rate1_flip_pos[slot];
        flip_mag_q[slot] <= rate1_flip_mag[slot];
        cand_word_q[slot] <= rep_word[slot];
        origin_q[slot] <= ListIdxW'(slot);
        tab_least_pos_q[slot] <= spc_least_pos[slot];
        tab_least_mag_q[slot] <= spc_least_mag[slot];
        tab_least_hard_q[slot] <= spc_least_hard[slot];
        tab_flip_pos_q[slot] <= spc_flip_pos[slot];
        tab_flip_mag_q[slot] <= spc_flip_mag[slot];
        tab_word_q[slot] <= spc_word[slot];
      end
    end else if (issue_late) begin
      tab_flip_q <= spc_flip;
    end else if (surv_step) begin
      for (int slot = 0; slot < ListMax; slot++) begin
        x_q[slot] <= x_q[parent[slot]];
        origin_q[slot] <= origin_q[parent[slot]];
        if (class_spc) begin
          if (step_q == '0) begin
            x_q[slot] <= tab_word_q[origin_q[parent[slot]]][cand_number[slot]];
          end else if (flipped[slot]) begin
            x_q[slot] <= x_q[parent[slot]] ^ tab_flip_q[origin_q[parent[slot]]];
          end
        end else if (class_rep) begin
          for (int k = 0; k < NodeMax; k++) begin
            x_q[slot][k] <= size_mask[k]
                && cand_word_q[parent[slot]][cand_number[slot]][k[2:0]&period_mask];
          end
        end else if (flipped[slot]) begin
          x_q[slot][flip_pos_q[parent[slot]][0]] <= !x_q[parent[slot]][flip_pos_q[parent[slot]][0]];
        end
        for (int step = 0; step + 1 < FlipMax; step++) begin
          flip_pos_q[slot][step] <= flip_pos_q[parent[slot]][step+1];
          flip_mag_q[slot][step] <= flip_mag_q[parent[slot]][step+1];
        end
      end
    end
  end

  // candidates

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_sort_cand_valid <= 1'b0;
      node_sort_cand <= '0;
    end else begin
      node_sort_cand_valid <= issue_first || issue_next || issue_late;
      if (issue_first) begin
        node_sort_cand <= '0;
        node_sort_cand.list_log2 <= cmd_q.list_log2;
        node_sort_cand.node_last <= step_total == StepW'(1);
        for (int slot = 0; slot < ListMax; slot++) begin
          node_sort_cand.cand[CandPerPath*slot].valid <= valid_q[slot];
          if (class_spc) begin
            for (int j = 0; j < CandPerPath; j++) begin
              node_sort_cand.cand[CandPerPath*slot+j].valid <=
                  valid_q[slot] && (RepCountW'(j) < spc_count[slot]);
              node_sort_cand.cand[CandPerPath*slot+j].metric <= pm_add(
                  pm_q[slot], (SumW + 1)'(spc_metric[slot][j])
              );
            end
          end else if (class_rep) begin
            for (int j = 0; j < CandPerPath; j++) begin
              node_sort_cand.cand[CandPerPath*slot+j].valid <=
                  valid_q[slot] && (RepCountW'(j) < rep_count[slot]);
              node_sort_cand.cand[CandPerPath*slot+j].metric <= pm_add(
                  pm_q[slot], (SumW + 1)'(rep_metric[slot][j])
              );
            end
          end else if (class_rate1) begin
            node_sort_cand.cand[CandPerPath*slot].metric <= pm_q[slot];
            node_sort_cand.cand[CandPerPath*slot+1].valid <= valid_q[slot] && list_multi;
            node_sort_cand.cand[CandPerPath*slot+1].metric <= pm_add(
                pm_q[slot], (SumW + 1)'(rate1_least_mag[slot])
            );
          end else begin
            node_sort_cand.cand[CandPerPath*slot].metric <=
                pm_add(pm_q[slot], (SumW + 1)'(acc_q[slot]) + (SumW + 1)'(prep_neg_sum[slot]));
          end
        end
      end else if (issue_next) begin
        node_sort_cand.node_last <= (step_q + StepW'(2)) == step_total;
        for (int slot = 0; slot < ListMax; slot++) begin
          node_sort_cand.cand[CandPerPath*slot].valid <= sort_eng_surv.valid[slot];
          node_sort_cand.cand[CandPerPath*slot].metric <= sort_eng_surv.metric[slot];
          node_sort_cand.cand[CandPerPath*slot+1].valid <= sort_eng_surv.valid[slot];
          node_sort_cand.cand[CandPerPath*slot+1].metric <= pm_add(
              sort_eng_surv.metric[slot], (SumW + 1)'(flip_mag_q[parent[slot]][FlipNext])
          );
        end
      end else if (issue_late) begin
        node_sort_cand <= '0;
        node_sort_cand.list_log2 <= cmd_q.list_log2;
        node_sort_cand.node_last <= (step_q + StepW'(1)) == step_total;
        for (int slot = 0; slot < ListMax; slot++) begin
          node_sort_cand.cand[CandPerPath*slot].valid <= valid_q[slot];
          node_sort_cand.cand[CandPerPath*slot].metric <= pm_q[slot];
          node_sort_cand.cand[CandPerPath*slot+1].valid <= valid_q[slot] && list_multi;
          node_sort_cand.cand[CandPerPath*slot+1].metric <= pm_add(pm_q[slot], spc_increment[slot]);
        end
      end
    end
  end

  // node reliability for abandonment

  logic node_first_beat;

  assign node_first_beat = (state_q == NODE_IDLE || state_q == NODE_PREP) && beat_accept &&
      tree_node_llr_first;

  gal_node_rel u_rel (
      .clk               (clk),
      .rst_n             (rst_n),
      .node_first_beat   (node_first_beat),
      .prep_valid        (sum_valid_q),
      .prep_last         (sum_last_q),
      .prep_mag_sum      (prep_mag_sum),
      .issue_first       (issue_first),
      .node_class        (cmd_q.node_class),
      .level             (cmd_q.level),
      .bit_base          (cmd_q.bit_base),
      .node_crc_rel_valid(node_crc_rel_valid),
      .node_crc_rel      (node_crc_rel)
  );

  // node result

  logic [NodeMax-1:0] info_mask;

  // information positions counted from the node's last bit
  always_comb begin
    info_mask = '0;
    for (int k = 0; k < NodeMax; k++) begin
      if (size_mask[k] && (k + 1 == NodeMax || !size_mask[k+1])) begin
        case (cmd_q.node_class)
          NODE_RATE1: info_mask = size_mask;
          NODE_REP: info_mask[k] = 1'b1;
          NODE_TYPE1: info_mask[k-:2] = 2'b11;
          NODE_TYPE2: info_mask[k-:3] = 3'b111;
          NODE_TYPE5: info_mask[k-:5] = 5'b11101;
          NODE_SPC: info_mask = size_mask & ~NodeMax'(1);
          NODE_TYPE3: info_mask = size_mask & ~NodeMax'(3);
          NODE_TYPE4: info_mask = size_mask & ~NodeMax'(7);
          default: ;
        endcase
      end
    end
  end

  logic bits_valid_q;
  logic [ListMax-1:0][NodeMax-1:0] bits_u_q;
  logic [NodeMax-1:0] bits_info_mask_q;
  logic [NodeLogMax:0] bits_size_q;
  logic [DecLogNMax-1:0] bits_base_q;
  logic bits_decode_last_q;

  assign node_tree_x_valid = x_out_q;
  always_comb begin
    for (int slot = 0; slot < ListMax; slot++) begin
      node_tree_x[slot] = x_q[slot];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bits_valid_q <= 1'b0;
      bits_decode_last_q <= 1'b0;
    end else begin
      bits_valid_q <= x_out_q;
      if (x_out_q) begin
        bits_decode_last_q <= cmd_q.decode_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (x_out_q) begin
      for (int slot = 0; slot < ListMax; slot++) begin
        bits_u_q[slot] <= polar_transform(x_q[slot]);
      end
      bits_info_mask_q <= info_mask;
      bits_size_q <= (cmd_q.level > LogNW'(NodeLogMax))
          ? (NodeLogMax + 1)'(NodeMax) : (NodeLogMax + 1)'(1 << cmd_q.level);
      bits_base_q <= cmd_q.bit_base;
    end
  end

  assign node_crc_bits.u = bits_u_q;
  assign node_crc_bits.info_mask = bits_info_mask_q;
  assign node_crc_bits.size = bits_size_q;
  assign node_crc_bits.bit_base = bits_base_q;
  assign node_crc_bits.decode_last = bits_decode_last_q;
  assign node_crc_bits_valid = bits_valid_q;
  assign node_tree_bits_valid = bits_valid_q;
  assign node_tree_busy = (state_q == NODE_WAIT) || (state_q == NODE_NEXT) || (state_q == NODE_OUT)
      || bits_valid_q;

endmodule
