module gal_tb_engine_probe
  import gal_pkg::*;
  import gal_tb_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              srch_tree_start_valid,
    input logic              tree_srch_start_ready,
    input gal_engine_start_t srch_tree_start,
    input logic              tree_srch_end_valid,
    input logic              crc_srch_verdict_valid,
    input logic              srch_crc_verdict_ready,
    input gal_verdict_t      crc_srch_verdict,

    // engine internals, read only
    input logic [2:0] exec_state,
    input logic       exec_next_valid,
    input logic       exec_node_done,
    input logic       exec_node_last,
    input logic       node_sort_cand_valid,
    input logic       sort_node_end,
    input logic       crc_tree_room,
    input logic       crc_stop_current,
    input logic       crc_map_pop,
    input logic       crc_start_pop
);

  // gal_tree_exec's states
  localparam logic [2:0] ExecFetch = 3'd1;
  localparam logic [2:0] ExecDescend = 3'd2;
  localparam logic [2:0] ExecEval = 3'd3;
  localparam logic [2:0] ExecLast = 3'd4;

  int engine;

  // the engine index is taken from the g_engine scope that holds this instance
  initial begin
    string path;
    path = $sformatf("%m");
    engine = 0;
    for (int i = 0; i + 9 < path.len(); i++) begin
      if (path.substr(i, i + 8) == "g_engine[") begin
        engine = path.substr(i + 9, path.len() - 1).atoi();
      end
    end
    engine_probes++;
  end

  always @(posedge clk) begin
    engine_event_t record;
    if (rst_n) begin
      record.cycle = cycle;
      record.engine = engine;
      record.hit = 1'b0;
      record.aborted = 1'b0;
      if (srch_tree_start_valid && tree_srch_start_ready) begin
        record.kind = EngineStart;
        record.tag = int'(srch_tree_start.tag);
        engine_events.push_back(record);
      end
      if (tree_srch_end_valid) begin
        record.kind = EngineEnd;
        record.tag = -1;
        engine_events.push_back(record);
      end
      if (crc_srch_verdict_valid && srch_crc_verdict_ready) begin
        record.kind = EngineVerdict;
        record.tag = int'(crc_srch_verdict.tag);
        record.hit = crc_srch_verdict.hit;
        record.aborted = crc_srch_verdict.aborted;
        engine_events.push_back(record);
      end
    end
  end

  // cycle split of the open decode
  bit split_open;
  bit split_ended;
  bit split_stopped;
  bit split_in_step;
  int split_maps;
  int split_stop_node;
  engine_split_t split;
  split_cause_e split_trail[$];
  int split_node_ends[$];

  function automatic split_cause_e split_cause();
    if (!crc_tree_room) begin
      return (crc_srch_verdict_valid && !srch_crc_verdict_ready) ? SplitVerdict : SplitQueue;
    end
    if (split_stopped || crc_stop_current) return SplitStop;
    if (split_ended || tree_srch_end_valid || exec_state == ExecLast) return SplitLast;
    if (split_in_step || node_sort_cand_valid) return SplitStep;
    if ((exec_state == ExecFetch && !exec_next_valid) ||
        (exec_state == ExecEval && exec_node_done && !exec_node_last && !exec_next_valid)) begin
      return SplitSched;
    end
    if (exec_state == ExecFetch || exec_state == ExecDescend || exec_state == ExecEval) begin
      return SplitDescent;
    end
    return SplitOther;
  endfunction

  // The work after the stopping node's last survivors is dropped, so those cycles up to the
  // stop condition are the stop test's, unless the engine waited for gal_crc in them.
  function automatic void split_close();
    int first_dropped = split_trail.size();
    if (split_stop_node > 0 && split_stop_node <= split_node_ends.size()) begin
      first_dropped = split_node_ends[split_stop_node-1] + 1;
    end
    foreach (split.cycles[c]) split.cycles[c] = 0;
    foreach (split_trail[i]) begin
      split_cause_e cause = split_trail[i];
      if (i >= first_dropped && cause != SplitStop && cause != SplitQueue &&
          cause != SplitVerdict) begin
        cause = SplitStopTest;
      end
      split.cycles[cause]++;
    end
    split.ready_cycle = cycle;
    split.stopped = split_stopped;
    engine_splits[split_key(split.start_cycle, engine)] = split;
    split_open = 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      split_open = 1'b0;
    end else begin
      if (split_open && split_ended && tree_srch_start_ready) begin
        split_close();
      end
      if (split_open) begin
        if (crc_start_pop) split_maps = 0;
        if (crc_map_pop) split_maps++;
        if (crc_stop_current && !split_stopped) split_stop_node = split_maps;
        split_trail.push_back(split_cause());
        if (sort_node_end) begin
          split_node_ends.push_back(split_trail.size() - 1);
          split_in_step = 1'b0;
        end else if (node_sort_cand_valid) begin
          split_in_step = 1'b1;
        end
        if (crc_stop_current) split_stopped = 1'b1;
        if (tree_srch_end_valid) split_ended = 1'b1;
      end
      if (srch_tree_start_valid && tree_srch_start_ready) begin
        split_open = 1'b1;
        split_ended = 1'b0;
        split_stopped = 1'b0;
        split_in_step = 1'b0;
        split_maps = 0;
        split_stop_node = 0;
        split_trail.delete();
        split_node_ends.delete();
        split.engine = engine;
        split.tag = int'(srch_tree_start.tag);
        split.start_cycle = cycle;
        split_trail.push_back(SplitDescent);
      end
    end
  end

endmodule

// attached to every gal_engine, so a build without that module runs without it
bind gal_engine gal_tb_engine_probe u_engine_probe (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .srch_tree_start_valid (srch_tree_start_valid),
    .tree_srch_start_ready (tree_srch_start_ready),
    .srch_tree_start       (srch_tree_start),
    .tree_srch_end_valid   (tree_srch_end_valid),
    .crc_srch_verdict_valid(crc_srch_verdict_valid),
    .srch_crc_verdict_ready(srch_crc_verdict_ready),
    .crc_srch_verdict      (crc_srch_verdict),
    .exec_state            (u_tree.u_exec.state_q),
    .exec_next_valid       (u_tree.u_exec.next_valid_q),
    .exec_node_done        (u_tree.u_exec.node_done),
    .exec_node_last        (u_tree.u_exec.cur_node_last),
    .node_sort_cand_valid  (node_sort_cand_valid),
    .sort_node_end         (sort_eng_surv_valid && sort_eng_surv.node_last),
    .crc_tree_room         (crc_tree_room),
    .crc_stop_current      (u_crc.stop_current),
    .crc_map_pop           (u_crc.event_pop && u_crc.event_head.kind == CRC_OP_MAP),
    .crc_start_pop         (u_crc.event_pop && u_crc.event_head.kind == CRC_OP_START)
);
