module gal_srch_cand_read
  import gal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          front_cand_fetch_valid,
    input gal_srch_job_t front_cand_job,

    output logic cand_top_list_bad,
    output logic cand_top_list_err_read,

    input  logic            [CandListIdxW-1:0] front_cand_index,
    output gal_cand_entry_t                    cand_front_entry,
    output logic                               cand_front_duplicate,

    output logic             srch_dma_rd_req_valid,
    input  logic             dma_srch_rd_req_ready,
    output gal_dma_req_t     srch_dma_rd_req,
    input  logic             dma_srch_rd_beat_valid,
    output logic             srch_dma_rd_beat_ready,
    input  gal_dma_rd_beat_t dma_srch_rd_beat
);

  logic cand_top_list_done;
  logic cand_top_list_err;

  gal_srch_cand u_cand (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .front_cand_fetch_valid(front_cand_fetch_valid),
      .front_cand_job        (front_cand_job),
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

  // the error flag as gal_srch reads it
  assign cand_top_list_err_read = cand_top_list_done && cand_top_list_err;

endmodule
