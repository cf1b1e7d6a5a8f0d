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
    input gal_verdict_t      crc_srch_verdict
);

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
    .crc_srch_verdict      (crc_srch_verdict)
);
