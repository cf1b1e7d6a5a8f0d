module gal_crc_out
  import gal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic            path_out_valid,
    output logic            out_path_ready,
    input  gal_crc_winner_t path_out_winner,

    input logic [PairsPerEngine-1:0][CrcKMax-1:0][DciKW-1:0] crc_pi,

    output logic         crc_srch_verdict_valid,
    input  logic         srch_crc_verdict_ready,
    output gal_verdict_t crc_srch_verdict
);

  localparam int unsigned VerdictDepth = PairsPerEngine;
  localparam int unsigned VerdictCountW = $clog2(VerdictDepth + 1);

  typedef enum logic [1:0] {
    OUT_IDLE,
    OUT_SUM,
    OUT_DEINT,
    OUT_PUSH
  } out_state_e;

  out_state_e state_q;
  gal_crc_winner_t winner_q;
  logic [CrcChunkW-1:0] chunk_q;
  logic [CrcChunkW-1:0] chunk_last;
  gal_verdict_t verdict_q;
  gal_verdict_t verdict_head;
  logic verdict_push;
  logic verdict_push_ready;

  assign out_path_ready = state_q == OUT_IDLE;
  assign chunk_last = CrcChunkW'((winner_q.k - DciKW'(1)) >> $clog2(CrcLanes));
  assign verdict_push = (state_q == OUT_PUSH) && verdict_push_ready;

  // payload deinterleave, one chunk of information bits per cycle

  logic [CrcChunks*CrcLanes-1:0][DciKW-1:0] pi_table;
  logic [CrcLanes-1:0][DciKW-1:0] chunk_pi;
  logic [CrcLanes-1:0] chunk_bit;
  logic [CrcLanes-1:0] chunk_payload;
  logic [CrcPayloadW-1:0] payload_set;

  always_comb begin
    pi_table = '0;
    pi_table[CrcKMax-1:0] = crc_pi[winner_q.buffer];
    for (int j = 0; j < CrcLanes; j++) begin
      chunk_pi[j] = pi_table[CrcLanes*chunk_q+j];
      chunk_bit[j] = winner_q.bits[CrcLanes*chunk_q+j];
      chunk_payload[j] = (DciKW'(CrcLanes * chunk_q + j) < winner_q.k) &&
          (chunk_pi[j] < DciKW'(winner_q.a));
    end
    payload_set = '0;
    for (int i = 0; i < CrcPayloadW; i++) begin
      for (int j = 0; j < CrcLanes; j++) begin
        if (chunk_payload[j] && chunk_bit[j] && (chunk_pi[j] == DciKW'(i))) begin
          payload_set[i] = 1'b1;
        end
      end
    end
  end

  // rnti index and absolute metric

  logic [RntiIdxW-1:0] rnti_index;
  logic [AbsPmW:0] abs_sum;

  always_comb begin
    rnti_index = '0;
    for (int r = RntiMax - 1; r >= 0; r--) begin
      if (winner_q.rnti_mask[r]) begin
        rnti_index = RntiIdxW'(r);
      end
    end
  end

  assign abs_sum = {1'b0, winner_q.acc} + (AbsPmW + 1)'(winner_q.metric);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= OUT_IDLE;
      winner_q  <= '0;
      chunk_q   <= '0;
      verdict_q <= '0;
    end else begin
      case (state_q)
        OUT_IDLE: begin
          if (path_out_valid) begin
            winner_q <= path_out_winner;
            state_q  <= OUT_SUM;
          end
        end

        OUT_SUM: begin
          verdict_q <= '0;
          verdict_q.buffer <= winner_q.buffer;
          verdict_q.tag <= winner_q.tag;
          verdict_q.aborted <= winner_q.aborted;
          verdict_q.hit <= winner_q.hit;
          if (winner_q.hit) begin
            verdict_q.rnti_index <= rnti_index;
            verdict_q.abs_metric <= abs_sum[AbsPmW] ? '1 : abs_sum[AbsPmW-1:0];
          end
          chunk_q <= '0;
          state_q <= winner_q.hit ? OUT_DEINT : OUT_PUSH;
        end

        OUT_DEINT: begin
          verdict_q.payload <= verdict_q.payload | PayloadW'(payload_set);
          if (chunk_q == chunk_last) begin
            state_q <= OUT_PUSH;
          end else begin
            chunk_q <= chunk_q + CrcChunkW'(1);
          end
        end

        OUT_PUSH: begin
          if (verdict_push_ready) begin
            state_q <= OUT_IDLE;
          end
        end

        default: state_q <= OUT_IDLE;
      endcase
    end
  end

  // one verdict can wait per buffer pair

  logic [VerdictCountW-1:0] verdict_count;
  logic unused_count;

  assign unused_count = ^verdict_count;

  gal_fifo #(
      .Width($bits(gal_verdict_t)),
      .Depth(VerdictDepth)
  ) u_verdict_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(verdict_push),
      .push_ready(verdict_push_ready),
      .push_data (verdict_q),
      .pop_valid (crc_srch_verdict_valid),
      .pop_ready (srch_crc_verdict_ready),
      .pop_data  (verdict_head),
      .count     (verdict_count)
  );

  // the fifo store has no reset, so aborted is gated with the valid
  always_comb begin
    crc_srch_verdict         = verdict_head;
    crc_srch_verdict.aborted = crc_srch_verdict_valid && verdict_head.aborted;
  end

endmodule
