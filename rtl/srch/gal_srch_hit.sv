module gal_srch_hit
  import gal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input gal_srch_job_t                                   job_table    [SrchJobSlots],
    input logic          [SrchJobSlots-1:0]                job_stop,
    input logic          [SrchJobSlots-1:0][HitCountW-1:0] job_hit_count,

    input  logic          store_hit_valid,
    output logic          hit_store_ready,
    input  gal_srch_hyp_t store_hit_hyp,
    input  gal_verdict_t  store_hit_verdict,

    output logic                    hit_top_written_valid,
    output logic [ SrchJobIdxW-1:0] hit_top_written_job,
    output logic                    hit_top_wr_err_valid,
    output logic [ SrchJobIdxW-1:0] hit_top_wr_err_job,
    output logic [SrchJobSlots-1:0] hit_top_job_busy,

    output logic             srch_dma_wr_req_valid,
    input  logic             dma_srch_wr_req_ready,
    output gal_dma_req_t     srch_dma_wr_req,
    output logic             srch_dma_wr_beat_valid,
    input  logic             dma_srch_wr_beat_ready,
    output gal_dma_wr_beat_t srch_dma_wr_beat,
    input  logic             dma_srch_wr_rsp_valid,
    output logic             srch_dma_wr_rsp_ready,
    input  logic             dma_srch_wr_rsp_err
);

  localparam int unsigned HitBeats = HitBytes / AxiBeatBytes;
  localparam int unsigned HitShift = $clog2(HitBytes);

  typedef enum logic [2:0] {
    HIT_IDLE,
    HIT_MERGE,
    HIT_CHECK,
    HIT_ISSUE,
    HIT_WRITE
  } hit_state_e;

  typedef struct packed {
    logic [CceIdxW-1:0] start_cce;
    logic [DciAW-1:0]   a;
    logic [RntiW-1:0]   rnti;
  } hit_key_t;

  hit_state_e                      state_q;
  // verilator lint_off UNUSEDSIGNAL
  // the buffer and tag of a verdict, and the job fields other than the record ones, are not used
  gal_verdict_t                    verdict_q;
  gal_srch_hyp_t                   verdict_hyp_q;
  // verilator lint_on UNUSEDSIGNAL
  logic          [SrchJobIdxW-1:0] job_q;
  logic                            best_valid_q;
  gal_hit_t                        best_q;
  hit_key_t                        key_q          [CandListMax];
  logic                            beat_second_q;
  logic                            rsp_pending_q;
  // verilator lint_off UNUSEDSIGNAL
  // only the job's RNTIs and result address are read here
  gal_srch_job_t                   verdict_job;
  gal_srch_job_t                   best_job;
  // verilator lint_on UNUSEDSIGNAL
  gal_hit_t                        verdict_record;
  logic                            verdict_hit;
  logic                            verdict_better;
  hit_key_t                        best_key;
  logic                            best_duplicate;
  logic          [  HitCountW-1:0] best_hit_count;
  logic                            verdict_take;
  logic                            req_take;
  logic                            beat_take;
  logic                            rsp_take;
  logic                            write_issue;
  logic                            duplicate_q;
  logic          [   AxiAddrW-1:0] record_addr_q;
  logic          [   AxiAddrW-1:0] next_addr_q;

  assign verdict_take = store_hit_valid && hit_store_ready;
  assign req_take = srch_dma_wr_req_valid && dma_srch_wr_req_ready;
  assign beat_take = srch_dma_wr_beat_valid && dma_srch_wr_beat_ready;
  assign rsp_take = dma_srch_wr_rsp_valid && srch_dma_wr_rsp_ready;

  // record of the latched verdict
  assign verdict_job = job_table[verdict_hyp_q.job];
  assign verdict_hit = verdict_q.hit && !verdict_q.aborted && !job_stop[verdict_hyp_q.job];

  always_comb begin
    verdict_record = '0;
    // bits at and above A are cleared whatever the engine leaves there
    for (int i = 0; i < PayloadW; i++) begin
      verdict_record.payload[i] = verdict_q.payload[i] && (i < int'(verdict_hyp_q.a));
    end
    verdict_record.agg_level  = 8'(verdict_hyp_q.agg_level);
    verdict_record.start_cce  = verdict_hyp_q.start_cce;
    verdict_record.cand_index = 16'(verdict_hyp_q.cand_index);
    verdict_record.a_len      = verdict_hyp_q.a;
    verdict_record.rnti_index = 8'(verdict_q.rnti_index);
    verdict_record.rnti       = verdict_job.rnti[verdict_q.rnti_index];
    verdict_record.abs_metric = 32'(verdict_q.abs_metric);
  end

  // the first size keeps a tie
  assign verdict_better = !best_valid_q || (verdict_q.abs_metric < best_q.abs_metric[AbsPmW-1:0]);

  // earlier hits of the job
  assign best_job       = job_table[job_q];
  assign best_hit_count = job_hit_count[job_q];
  assign best_key       = '{start_cce: best_q.start_cce, a: best_q.a_len, rnti: best_q.rnti};

  always_comb begin
    best_duplicate = 1'b0;
    for (int k = 0; k < CandListMax; k++) begin
      if ((HitCountW'(k) < best_hit_count) && (key_q[k] == best_key)) begin
        best_duplicate = 1'b1;
      end
    end
  end

  assign write_issue = (state_q == HIT_ISSUE) && best_valid_q && !job_stop[job_q] && !duplicate_q;

  assign hit_top_written_valid = write_issue;
  assign hit_top_written_job = job_q;
  assign hit_top_wr_err_valid = rsp_take && dma_srch_wr_rsp_err;
  assign hit_top_wr_err_job = job_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q                <= HIT_IDLE;
      verdict_q              <= '0;
      verdict_hyp_q          <= '0;
      job_q                  <= '0;
      best_valid_q           <= 1'b0;
      best_q                 <= '0;
      duplicate_q            <= 1'b0;
      record_addr_q          <= '0;
      next_addr_q            <= '0;
      beat_second_q          <= 1'b0;
      rsp_pending_q          <= 1'b0;
      hit_store_ready        <= 1'b0;
      srch_dma_wr_req_valid  <= 1'b0;
      srch_dma_wr_req        <= '0;
      srch_dma_wr_beat_valid <= 1'b0;
      srch_dma_wr_beat       <= '0;
      srch_dma_wr_rsp_ready  <= 1'b0;
    end else begin
      srch_dma_wr_beat.strb <= '1;
      unique case (state_q)
        HIT_IDLE: begin
          hit_store_ready <= !verdict_take;
          if (verdict_take) begin
            state_q       <= HIT_MERGE;
            verdict_q     <= store_hit_verdict;
            verdict_hyp_q <= store_hit_hyp;
            job_q         <= store_hit_hyp.job;
          end else if (best_valid_q && job_stop[job_q]) begin
            best_valid_q <= 1'b0;
          end
        end

        // best of the sizes of one candidate
        HIT_MERGE: begin
          if (verdict_hit && verdict_better) begin
            best_valid_q <= 1'b1;
            best_q       <= verdict_record;
          end
          if (verdict_hyp_q.cand_last) begin
            state_q <= HIT_CHECK;
          end else begin
            state_q         <= HIT_IDLE;
            hit_store_ready <= 1'b1;
          end
        end

        // key compare registered
        HIT_CHECK: begin
          state_q       <= HIT_ISSUE;
          duplicate_q   <= best_duplicate;
          record_addr_q <= (best_hit_count == '0) ? best_job.dst_addr : next_addr_q;
        end

        HIT_ISSUE: begin
          if (write_issue) begin
            state_q               <= HIT_WRITE;
            next_addr_q           <= {record_addr_q[AxiAddrW-1:HitShift] + 1'b1, HitShift'(0)};
            srch_dma_wr_req_valid <= 1'b1;
            srch_dma_wr_req.addr  <= record_addr_q;
            srch_dma_wr_req.beats <= DmaReqBeatsW'(HitBeats);
            srch_dma_wr_rsp_ready <= 1'b1;
            rsp_pending_q         <= 1'b1;
            beat_second_q         <= 1'b0;
          end else begin
            state_q         <= HIT_IDLE;
            best_valid_q    <= 1'b0;
            hit_store_ready <= 1'b1;
          end
        end

        HIT_WRITE: begin
          if (req_take) begin
            srch_dma_wr_req_valid  <= 1'b0;
            srch_dma_wr_beat_valid <= 1'b1;
            srch_dma_wr_beat.data  <= best_q[AxiDataW-1:0];
            srch_dma_wr_beat.last  <= 1'b0;
          end
          if (beat_take) begin
            beat_second_q <= 1'b1;
            if (beat_second_q) begin
              srch_dma_wr_beat_valid <= 1'b0;
            end else begin
              srch_dma_wr_beat.data <= best_q[2*AxiDataW-1:AxiDataW];
              srch_dma_wr_beat.last <= 1'b1;
            end
          end
          if (rsp_take) begin
            srch_dma_wr_rsp_ready <= 1'b0;
            rsp_pending_q         <= 1'b0;
          end
          if (!srch_dma_wr_req_valid && !srch_dma_wr_beat_valid && beat_second_q &&
              !rsp_pending_q) begin
            state_q         <= HIT_IDLE;
            best_valid_q    <= 1'b0;
            hit_store_ready <= 1'b1;
          end
        end

        default: state_q <= HIT_IDLE;
      endcase
    end
  end

  // hit keys in write order
  always_ff @(posedge clk) begin
    if (write_issue) begin
      key_q[best_hit_count[CandListIdxW-1:0]] <= best_key;
    end
  end

  always_comb begin
    for (int j = 0; j < SrchJobSlots; j++) begin
      hit_top_job_busy[j] = (job_q == SrchJobIdxW'(j)) && ((state_q != HIT_IDLE) || best_valid_q);
    end
  end

endmodule
