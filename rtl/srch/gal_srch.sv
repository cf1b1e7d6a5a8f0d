module gal_srch
  import gal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                          host_srch_job_valid,
    output logic                          srch_host_job_ready,
    // verilator lint_off UNUSEDSIGNAL
    // the slot stays with gal_host, which pairs dones with jobs by ring order
    input  gal_job_t                      host_srch_job,
    // verilator lint_on UNUSEDSIGNAL
    output logic                          srch_host_done_valid,
    input  logic                          host_srch_done_ready,
    output gal_job_done_t                 srch_host_done,
    input  logic          [RingCount-1:0] host_srch_abort,

    output logic             srch_dma_rd_req_valid,
    input  logic             dma_srch_rd_req_ready,
    output gal_dma_req_t     srch_dma_rd_req,
    input  logic             dma_srch_rd_beat_valid,
    output logic             srch_dma_rd_beat_ready,
    input  gal_dma_rd_beat_t dma_srch_rd_beat,

    output logic            srch_dma_gather_req_valid,
    input  logic            dma_srch_gather_req_ready,
    output gal_gather_req_t srch_dma_gather_req,

    output logic             srch_dma_wr_req_valid,
    input  logic             dma_srch_wr_req_ready,
    output gal_dma_req_t     srch_dma_wr_req,
    output logic             srch_dma_wr_beat_valid,
    input  logic             dma_srch_wr_beat_ready,
    output gal_dma_wr_beat_t srch_dma_wr_beat,
    input  logic             dma_srch_wr_rsp_valid,
    output logic             srch_dma_wr_rsp_ready,
    input  logic             dma_srch_wr_rsp_err,

    output logic           srch_cons_code_req_valid,
    input  logic           cons_srch_code_req_ready,
    output gal_code_req_t  srch_cons_code_req,
    input  logic           cons_srch_code_rsp_valid,
    output logic           srch_cons_code_rsp_ready,
    input  gal_code_rsp_t  cons_srch_code_rsp,
    output logic           srch_cons_build_valid,
    input  logic           cons_srch_build_ready,
    output gal_build_req_t srch_cons_build,
    input  logic           cons_srch_built_valid,
    output logic           srch_cons_built_ready,
    input  gal_buf_done_t  cons_srch_built,

    output logic           srch_rrec_fill_valid,
    input  logic           rrec_srch_fill_ready,
    output gal_fill_req_t  srch_rrec_fill,
    input  logic           rrec_srch_filled_valid,
    output logic           srch_rrec_filled_ready,
    input  gal_fill_done_t rrec_srch_filled,

    output logic              [EngineCount-1:0] srch_tree_start_valid,
    input  logic              [EngineCount-1:0] tree_srch_start_ready,
    output gal_engine_start_t [EngineCount-1:0] srch_tree_start,
    output logic              [EngineCount-1:0] srch_eng_abort,
    input  logic              [EngineCount-1:0] tree_srch_end_valid,
    input  logic              [EngineCount-1:0] crc_srch_verdict_valid,
    output logic              [EngineCount-1:0] srch_crc_verdict_ready,
    input  gal_verdict_t      [EngineCount-1:0] crc_srch_verdict
);

  localparam int unsigned JobCountW = $clog2(SrchJobSlots + 1);

  // job table
  gal_srch_job_t                                     job_table_q                 [SrchJobSlots];
  logic            [SrchJobSlots-1:0]                job_valid_q;
  logic            [SrchJobSlots-1:0]                job_issued_q;
  logic            [SrchJobSlots-1:0]                job_aborted_q;
  logic            [SrchJobSlots-1:0]                job_bus_err_q;
  logic            [SrchJobSlots-1:0]                job_bad_desc_q;
  logic            [SrchJobSlots-1:0][HitCountW-1:0] job_hit_count_q;
  logic            [ SrchJobIdxW-1:0]                job_tail_q;
  logic            [ SrchJobIdxW-1:0]                job_issue_q;
  logic            [ SrchJobIdxW-1:0]                job_head_q;
  logic            [   JobCountW-1:0]                job_count_q;
  logic            [SrchJobSlots-1:0]                job_abort_now;
  logic            [SrchJobSlots-1:0]                job_stop;
  gal_srch_job_t                                     job_new;
  logic                                              job_accept;
  logic                                              job_retire;
  logic            [   JobCountW-1:0]                job_count_next;

  // done stage
  logic                                              done_valid_q;
  gal_job_done_t                                     done_q;
  gal_status_e                                       head_status;

  // submodule events
  logic                                              front_top_issue_done;
  logic                                              front_top_bad_desc_valid;
  logic            [ SrchJobIdxW-1:0]                front_top_bad_desc_job;
  logic                                              front_top_bus_err_valid;
  logic            [ SrchJobIdxW-1:0]                front_top_bus_err_job;
  logic            [SrchJobSlots-1:0]                front_top_job_busy;
  logic                                              cand_top_list_done;
  logic                                              cand_top_list_bad;
  logic                                              cand_top_list_err;
  logic                                              hit_top_written_valid;
  logic            [ SrchJobIdxW-1:0]                hit_top_written_job;
  logic                                              hit_top_wr_err_valid;
  logic            [ SrchJobIdxW-1:0]                hit_top_wr_err_job;
  logic            [SrchJobSlots-1:0]                hit_top_job_busy;
  logic            [SrchJobSlots-1:0]                store_top_job_busy;

  // front to candidate list
  logic                                              front_cand_fetch_valid;
  logic            [CandListIdxW-1:0]                front_cand_index;
  gal_cand_entry_t                                   cand_front_entry;
  logic                                              cand_front_duplicate;

  // front to verdict store to hit writer
  logic                                              front_store_assign_valid;
  gal_srch_hyp_t                                     front_store_assign_hyp;
  logic                                              store_front_room;
  logic            [ EngineCount-1:0]                front_store_verdict_valid;
  logic            [ EngineCount-1:0][  HypTagW-1:0] front_store_verdict_tag;
  logic            [ EngineCount-1:0]                front_store_verdict_dropped;
  gal_verdict_t    [ EngineCount-1:0]                front_store_verdict;
  logic                                              store_hit_valid;
  logic                                              hit_store_ready;
  gal_srch_hyp_t                                     store_hit_hyp;
  gal_verdict_t                                      store_hit_verdict;

  // descriptor unpack
  // the host has checked every field, so only the ones this unit uses are kept
  always_comb begin
    job_new            = '0;
    job_new.search     = (host_srch_job.desc.opcode == OP_SEARCH);
    job_new.list_log2  = host_srch_job.desc.list_log2[ListLogW-1:0];
    job_new.rnti_count = host_srch_job.desc.rnti_count[RntiCountW-1:0];
    job_new.rnti       = host_srch_job.desc.rnti;
    job_new.src_addr   = host_srch_job.desc.src_addr[AxiAddrW-1:0];
    job_new.dst_addr   = host_srch_job.desc.dst_addr[AxiAddrW-1:0];
    job_new.cand_addr  = host_srch_job.desc.cand_addr[AxiAddrW-1:0];
    job_new.e_len      = host_srch_job.desc.e_len[EW-1:0];
    job_new.size0      = host_srch_job.desc.a_len[DciAW-1:0];
    job_new.size1      = host_srch_job.desc.size1[DciAW-1:0];
    job_new.cce_count  = host_srch_job.desc.cce_count[CceCountW-1:0];
    job_new.cand_count = host_srch_job.desc.cand_count[CandListCountW-1:0];
    job_new.threshold  = host_srch_job.desc.threshold;
    job_new.ring       = host_srch_job.ring;
  end

  // stop conditions per job
  always_comb begin
    for (int j = 0; j < SrchJobSlots; j++) begin
      job_abort_now[j] = job_valid_q[j] && host_srch_abort[job_table_q[j].ring];
      job_stop[j] = job_valid_q[j] &&
          (job_abort_now[j] || job_aborted_q[j] || job_bus_err_q[j] || job_bad_desc_q[j]);
    end
  end

  // accept and retire
  assign job_accept = host_srch_job_valid && srch_host_job_ready;
  assign job_retire = job_valid_q[job_head_q] && job_issued_q[job_head_q] &&
      !front_top_job_busy[job_head_q] && !store_top_job_busy[job_head_q] &&
      !hit_top_job_busy[job_head_q] &&
      (!done_valid_q || host_srch_done_ready);
  assign job_count_next = job_count_q + JobCountW'(job_accept) - JobCountW'(job_retire);

  always_comb begin
    head_status = STATUS_OK;
    if (job_aborted_q[job_head_q]) begin
      head_status = STATUS_ABORTED;
    end else if (job_bus_err_q[job_head_q]) begin
      head_status = STATUS_BUS_ERR;
    end else if (job_bad_desc_q[job_head_q]) begin
      head_status = STATUS_BAD_DESC;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q         <= '0;
      job_issued_q        <= '0;
      job_aborted_q       <= '0;
      job_bus_err_q       <= '0;
      job_bad_desc_q      <= '0;
      job_hit_count_q     <= '0;
      job_tail_q          <= '0;
      job_issue_q         <= '0;
      job_head_q          <= '0;
      job_count_q         <= '0;
      srch_host_job_ready <= 1'b0;
    end else begin
      srch_host_job_ready <= (job_count_next < JobCountW'(SrchJobSlots));
      job_count_q         <= job_count_next;

      for (int j = 0; j < SrchJobSlots; j++) begin
        if (job_abort_now[j]) begin
          job_aborted_q[j] <= 1'b1;
        end
      end

      if (front_top_issue_done) begin
        job_issued_q[job_issue_q] <= 1'b1;
        job_issue_q <= job_issue_q + SrchJobIdxW'(1);
      end

      if (cand_top_list_done && cand_top_list_bad) begin
        job_bad_desc_q[job_issue_q] <= 1'b1;
      end
      if (cand_top_list_done && cand_top_list_err) begin
        job_bus_err_q[job_issue_q] <= 1'b1;
      end
      if (front_top_bad_desc_valid) begin
        job_bad_desc_q[front_top_bad_desc_job] <= 1'b1;
      end
      if (front_top_bus_err_valid) begin
        job_bus_err_q[front_top_bus_err_job] <= 1'b1;
      end
      if (hit_top_wr_err_valid) begin
        job_bus_err_q[hit_top_wr_err_job] <= 1'b1;
      end
      if (hit_top_written_valid) begin
        job_hit_count_q[hit_top_written_job] <= job_hit_count_q[hit_top_written_job] +
            HitCountW'(1);
      end

      if (job_retire) begin
        job_valid_q[job_head_q] <= 1'b0;
        job_head_q <= job_head_q + SrchJobIdxW'(1);
      end

      // a job taken while its ring is aborting never runs
      if (job_accept) begin
        job_valid_q[job_tail_q]     <= 1'b1;
        job_issued_q[job_tail_q]    <= 1'b0;
        job_aborted_q[job_tail_q]   <= host_srch_abort[host_srch_job.ring];
        job_bus_err_q[job_tail_q]   <= 1'b0;
        job_bad_desc_q[job_tail_q]  <= 1'b0;
        job_hit_count_q[job_tail_q] <= '0;
        job_tail_q                  <= job_tail_q + SrchJobIdxW'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_accept) begin
      job_table_q[job_tail_q] <= job_new;
    end
  end

  // done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
      done_q       <= '0;
    end else begin
      if (job_retire) begin
        done_valid_q     <= 1'b1;
        done_q.ring      <= job_table_q[job_head_q].ring;
        done_q.status    <= head_status;
        done_q.hit_count <= job_hit_count_q[job_head_q];
      end else if (host_srch_done_ready) begin
        done_valid_q <= 1'b0;
      end
    end
  end

  assign srch_host_done_valid = done_valid_q;
  assign srch_host_done       = done_q;

  gal_srch_cand u_cand (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .front_cand_fetch_valid(front_cand_fetch_valid),
      .front_cand_job        (job_table_q[job_issue_q]),
      .cand_top_list_done    (cand_top_list_done),
      .cand_top_list_bad     (cand_top_list_bad),
      .cand_top_list_err     (cand_top_list_err),
      .front_cand_index      (front_cand_index),
      .cand_front_entry      (cand_front_entry),
      .cand_front_duplicate  (cand_front_duplicate),
      .srch_dma_rd_req_valid (srch_dma_rd_req_valid),
      .dma_srch_rd_req_ready (dma_srch_rd_req_ready),
      .srch_dma_rd_req       (srch_dma_rd_req),
      .dma_srch_rd_beat_valid(dma_srch_rd_beat_valid),
      .srch_dma_rd_beat_ready(srch_dma_rd_beat_ready),
      .dma_srch_rd_beat      (dma_srch_rd_beat)
  );

  gal_srch_front u_front (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .top_front_job_valid        (job_valid_q[job_issue_q] && !job_issued_q[job_issue_q]),
      .top_front_job_index        (job_issue_q),
      .job_table                  (job_table_q),
      .job_stop                   (job_stop),
      .front_top_issue_done       (front_top_issue_done),
      .front_top_bad_desc_valid   (front_top_bad_desc_valid),
      .front_top_bad_desc_job     (front_top_bad_desc_job),
      .front_top_bus_err_valid    (front_top_bus_err_valid),
      .front_top_bus_err_job      (front_top_bus_err_job),
      .front_top_job_busy         (front_top_job_busy),
      .front_cand_fetch_valid     (front_cand_fetch_valid),
      .cand_front_list_done       (cand_top_list_done),
      .front_cand_index           (front_cand_index),
      .cand_front_entry           (cand_front_entry),
      .cand_front_duplicate       (cand_front_duplicate),
      .front_store_assign_valid   (front_store_assign_valid),
      .front_store_assign_hyp     (front_store_assign_hyp),
      .store_front_room           (store_front_room),
      .front_store_verdict_valid  (front_store_verdict_valid),
      .front_store_verdict_tag    (front_store_verdict_tag),
      .front_store_verdict_dropped(front_store_verdict_dropped),
      .front_store_verdict        (front_store_verdict),
      .srch_cons_code_req_valid   (srch_cons_code_req_valid),
      .cons_srch_code_req_ready   (cons_srch_code_req_ready),
      .srch_cons_code_req         (srch_cons_code_req),
      .cons_srch_code_rsp_valid   (cons_srch_code_rsp_valid),
      .srch_cons_code_rsp_ready   (srch_cons_code_rsp_ready),
      .cons_srch_code_rsp         (cons_srch_code_rsp),
      .srch_cons_build_valid      (srch_cons_build_valid),
      .cons_srch_build_ready      (cons_srch_build_ready),
      .srch_cons_build            (srch_cons_build),
      .cons_srch_built_valid      (cons_srch_built_valid),
      .srch_cons_built_ready      (srch_cons_built_ready),
      .cons_srch_built            (cons_srch_built),
      .srch_rrec_fill_valid       (srch_rrec_fill_valid),
      .rrec_srch_fill_ready       (rrec_srch_fill_ready),
      .srch_rrec_fill             (srch_rrec_fill),
      .rrec_srch_filled_valid     (rrec_srch_filled_valid),
      .srch_rrec_filled_ready     (srch_rrec_filled_ready),
      .rrec_srch_filled           (rrec_srch_filled),
      .srch_dma_gather_req_valid  (srch_dma_gather_req_valid),
      .dma_srch_gather_req_ready  (dma_srch_gather_req_ready),
      .srch_dma_gather_req        (srch_dma_gather_req),
      .srch_tree_start_valid      (srch_tree_start_valid),
      .tree_srch_start_ready      (tree_srch_start_ready),
      .srch_tree_start            (srch_tree_start),
      .srch_eng_abort             (srch_eng_abort),
      .tree_srch_end_valid        (tree_srch_end_valid),
      .crc_srch_verdict_valid     (crc_srch_verdict_valid),
      .srch_crc_verdict_ready     (srch_crc_verdict_ready),
      .crc_srch_verdict           (crc_srch_verdict)
  );

  gal_srch_store u_store (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .front_store_assign_valid   (front_store_assign_valid),
      .front_store_assign_hyp     (front_store_assign_hyp),
      .store_front_room           (store_front_room),
      .front_store_verdict_valid  (front_store_verdict_valid),
      .front_store_verdict_tag    (front_store_verdict_tag),
      .front_store_verdict_dropped(front_store_verdict_dropped),
      .front_store_verdict        (front_store_verdict),
      .job_stop                   (job_stop),
      .store_hit_valid            (store_hit_valid),
      .hit_store_ready            (hit_store_ready),
      .store_hit_hyp              (store_hit_hyp),
      .store_hit_verdict          (store_hit_verdict),
      .store_top_job_busy         (store_top_job_busy)
  );

  gal_srch_hit u_hit (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .job_table             (job_table_q),
      .job_stop              (job_stop),
      .job_hit_count         (job_hit_count_q),
      .store_hit_valid       (store_hit_valid),
      .hit_store_ready       (hit_store_ready),
      .store_hit_hyp         (store_hit_hyp),
      .store_hit_verdict     (store_hit_verdict),
      .hit_top_written_valid (hit_top_written_valid),
      .hit_top_written_job   (hit_top_written_job),
      .hit_top_wr_err_valid  (hit_top_wr_err_valid),
      .hit_top_wr_err_job    (hit_top_wr_err_job),
      .hit_top_job_busy      (hit_top_job_busy),
      .srch_dma_wr_req_valid (srch_dma_wr_req_valid),
      .dma_srch_wr_req_ready (dma_srch_wr_req_ready),
      .srch_dma_wr_req       (srch_dma_wr_req),
      .srch_dma_wr_beat_valid(srch_dma_wr_beat_valid),
      .dma_srch_wr_beat_ready(dma_srch_wr_beat_ready),
      .srch_dma_wr_beat      (srch_dma_wr_beat),
      .dma_srch_wr_rsp_valid (dma_srch_wr_rsp_valid),
      .srch_dma_wr_rsp_ready (srch_dma_wr_rsp_ready),
      .dma_srch_wr_rsp_err   (dma_srch_wr_rsp_err)
  );

endmodule
