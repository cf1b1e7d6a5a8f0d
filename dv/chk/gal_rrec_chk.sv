module gal_rrec_chk
  import gal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          srch_rrec_fill_valid,
    input logic          rrec_srch_fill_ready,
    input gal_fill_req_t srch_rrec_fill,

    input logic           rrec_srch_filled_valid,
    input logic           srch_rrec_filled_ready,
    input gal_fill_done_t rrec_srch_filled,

    input logic          dma_rrec_llr_valid,
    input logic          rrec_dma_llr_ready,
    input gal_llr_beat_t dma_rrec_llr,

    input logic [EngineCount-1:0] tree_rrec_root_rd_en,
    input logic [EngineCount-1:0][EnginePairW-1:0] tree_rrec_root_rd_buffer,

    input gal_fill_req_t job_q,

    input logic                                                    root_clear,
    input logic                                                    preset_q,
    input logic                                                    wr_valid_s1,
    input logic [GatherLanes-1:0]                                  slot_valid_s1,
    input logic [GatherLanes-1:0][$clog2(DecNMax/GatherLanes)-1:0] slot_seg_s1,
    input logic                                                    wr_load,
    input logic [GatherLanes-1:0]                                  slot_valid,
    input logic [GatherLanes-1:0][$clog2(DecNMax/GatherLanes)-1:0] slot_seg
);

  logic fill_take;
  logic filled_take;
  logic beat_take;
  logic open_q;
  gal_fill_req_t fill_q;
  logic [EW:0] llr_total_q;
  logic [EW:0] llr_total;
  logic [2:0] writers;

  assign fill_take = srch_rrec_fill_valid && rrec_srch_fill_ready;
  assign filled_take = rrec_srch_filled_valid && srch_rrec_filled_ready;
  assign beat_take = dma_rrec_llr_valid && rrec_dma_llr_ready;
  assign llr_total = llr_total_q + (EW + 1)'(dma_rrec_llr.count);

  assign writers = {root_clear, preset_q, wr_valid_s1};

  // handshakes
  gal_stream_chk #(
      .Width($bits(gal_fill_req_t))
  ) u_fill (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(srch_rrec_fill_valid),
      .ready(rrec_srch_fill_ready),
      .data (srch_rrec_fill)
  );

  gal_stream_chk #(
      .Width($bits(gal_fill_done_t))
  ) u_filled (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rrec_srch_filled_valid),
      .ready(srch_rrec_filled_ready),
      .data (rrec_srch_filled)
  );

  gal_stream_chk #(
      .Width($bits(gal_llr_beat_t))
  ) u_llr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(dma_rrec_llr_valid),
      .ready(rrec_dma_llr_ready),
      .data (dma_rrec_llr)
  );

  // one fill at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      fill_q <= '0;
      llr_total_q <= '0;
    end else begin
      if (fill_take) begin
        open_q <= 1'b1;
        fill_q <= srch_rrec_fill;
        llr_total_q <= '0;
      end else if (filled_take) begin
        open_q <= 1'b0;
      end
      if (beat_take) begin
        llr_total_q <= dma_rrec_llr.last ? '0 : llr_total;
      end
    end
  end

  fill_mode_fits :
  assert property (@(posedge clk) disable iff (!rst_n) fill_take |->
      srch_rrec_fill.n_log2 >= LogNW'(DecLogNMin) && srch_rrec_fill.n_log2 <= LogNW'(DecLogNMax)
      && ((srch_rrec_fill.mode == RM_REPETITION)
          == ((EW + 1)'(srch_rrec_fill.e) >= ((EW + 1)'(1) << srch_rrec_fill.n_log2)))
      && srch_rrec_fill.mode != 2'd3 && srch_rrec_fill.e != '0)
  else $error("%m: fill request with a mode that does not fit E and N");

  filled_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rrec_srch_filled_valid |-> open_q)
  else $error("%m: filled response without a fill");

  llr_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rrec_dma_llr_ready |-> open_q)
  else $error("%m: LLR stream accepted outside a fill");

  // dense beats, exactly E LLRs per fill
  llr_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) dma_rrec_llr_valid |->
      dma_rrec_llr.count >= GatherLaneIdxW'(1) && dma_rrec_llr.count <= GatherLaneIdxW'(GatherLanes)
      && (dma_rrec_llr.last || dma_rrec_llr.count == GatherLaneIdxW'(GatherLanes)))
  else $error("%m: LLR beat count out of range");

  llr_total_is_e :
  assert property (@(posedge clk) disable iff (!rst_n) beat_take && dma_rrec_llr.last |->
      llr_total == (EW + 1)'(fill_q.e))
  else $error("%m: LLR stream length differs from E");

  // root buffer writes
  root_write_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(writers))
  else $error("%m: clear, preset and beat write in the same cycle");

  root_write_in_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      (root_clear || preset_q || wr_valid_s1) |-> open_q)
  else $error("%m: root buffer written outside a fill");

  beat_writes_a_slot :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid_s1 |-> slot_valid_s1 != '0)
  else $error("%m: routed beat with no slot to write");

  for (genvar j = 0; j < GatherLanes; j++) begin : g_slot
    slot_in_code :
    assert property (@(posedge clk) disable iff (!rst_n) wr_valid_s1 && slot_valid_s1[j] |->
        (int'(slot_seg_s1[j]) * GatherLanes) >> fill_q.n_log2 == 0)
    else $error("%m: slot %0d written outside the code", j);

    // the old sums of a beat are read while the beat before it is written
    slot_read_after_write :
    assert property (@(posedge clk) disable iff (!rst_n) wr_load && wr_valid_s1 |->
        !(slot_valid[j] && slot_valid_s1[j] && slot_seg[j] == slot_seg_s1[j]))
    else $error("%m: slot %0d read while the beat before wrote the same entry", j);
  end

  filled_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) rrec_srch_filled_valid |-> !wr_valid_s1)
  else $error("%m: filled response before the last root write");

  // pair of the open fill
  filled_names_fill :
  assert property (@(posedge clk) disable iff (!rst_n) rrec_srch_filled_valid |->
      rrec_srch_filled.buffer == fill_q.buffer && rrec_srch_filled.tag == fill_q.tag)
  else $error("%m: filled response names another pair or tag than its fill");

  root_write_to_fill_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      (root_clear || preset_q || wr_valid_s1) |-> job_q.buffer == fill_q.buffer)
  else $error("%m: root write to a pair other than the one being filled");

  // no engine reads the pair being filled
  for (genvar e = 0; e < EngineCount; e++) begin : g_engine
    logic [PairIdxW-1:0] read_pair;

    assign read_pair = PairIdxW'(PairsPerEngine * e + int'(tree_rrec_root_rd_buffer[e]));

    read_not_filling :
    assert property (@(posedge clk) disable iff (!rst_n)
        tree_rrec_root_rd_en[e] |-> !(open_q && read_pair == fill_q.buffer))
    else $error("%m: engine %0d reads pair %0d while it is filled", e, read_pair);
  end

endmodule

bind gal_rrec gal_rrec_chk u_chk (.*);
