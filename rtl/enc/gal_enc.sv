module gal_enc
  import gal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic     host_enc_job_valid,
    output logic     enc_host_job_ready,
    // an encode reads only its own descriptor fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  gal_job_t host_enc_job,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic          enc_host_done_valid,
    input  logic          host_enc_done_ready,
    output gal_job_done_t enc_host_done,

    input logic [RingCount-1:0] host_enc_abort,

    output logic             enc_dma_rd_req_valid,
    input  logic             dma_enc_rd_req_ready,
    output gal_dma_req_t     enc_dma_rd_req,
    input  logic             dma_enc_rd_beat_valid,
    output logic             enc_dma_rd_beat_ready,
    input  gal_dma_rd_beat_t dma_enc_rd_beat,

    output logic             enc_dma_wr_req_valid,
    input  logic             dma_enc_wr_req_ready,
    output gal_dma_req_t     enc_dma_wr_req,
    output logic             enc_dma_wr_beat_valid,
    input  logic             dma_enc_wr_beat_ready,
    output gal_dma_wr_beat_t enc_dma_wr_beat,
    input  logic             dma_enc_wr_rsp_valid,
    output logic             enc_dma_wr_rsp_ready,
    input  logic             dma_enc_wr_rsp_err,

    output logic              enc_cons_req_valid,
    input  logic              cons_enc_req_ready,
    output gal_enc_cons_req_t enc_cons_req,

    input  logic               cons_enc_mask_valid,
    output logic               enc_cons_mask_ready,
    input  gal_enc_mask_beat_t cons_enc_mask
);

  localparam int unsigned CrcW = 11;
  localparam int unsigned PartW = EncSegBeatW + 1;
  localparam int unsigned ClogW = 5;

  typedef enum logic [3:0] {
    FRONT_IDLE,
    FRONT_SIZE,
    FRONT_LOG,
    FRONT_BOUND,
    FRONT_CODE,
    FRONT_POST,
    FRONT_FETCH,
    FRONT_SEG,
    FRONT_RUN,
    FRONT_EVENT,
    FRONT_DRAIN,
    FRONT_FAIL
  } front_state_e;

  front_state_e state_q;
  logic job_ready_q;
  logic [RingIdxW-1:0] ring_q;
  logic [AxiAddrW-1:0] src_addr_q;
  logic [AxiAddrW-1:0] dst_addr_q;
  logic [UciAW-1:0] a_len_q;
  logic [UciEW-1:0] e_len_q;
  logic abort_hit;

  // code parameters
  logic size_two_seg;
  logic [UciAW-1:0] size_seg_len;
  logic [ClogW-1:0] log_e_q;
  logic [ClogW-1:0] log_k_q;
  logic log_below;
  logic [ClogW-1:0] code_n;
  logic [EW:0] code_size;
  logic two_seg_q;
  logic crc_long_q;
  logic [1:0] pc_count_q;
  logic [DmaReqBeatsW-1:0] rd_beats_q;
  logic [UciAW-1:0] seg_len_q;
  logic [UciAW-1:0] split_q;
  logic [EW-1:0] e_seg_q;
  logic [EncKW-1:0] k_q;
  logic [ClogW-1:0] n1_q;
  logic [ClogW-1:0] n2_q;
  logic pc_wm_q;
  logic [EncRowW-1:0] rows_q;
  logic [LogNW-1:0] n_log2_q;
  gal_rm_mode_e mode_q;
  logic [PartW-1:0] parts_q;
  logic [6:0] pad_q;

  // segments and buffers
  logic seg_q;
  logic buffer_ptr_q;
  logic [1:0] busy_q;
  gal_status_e fail_status_q;
  logic rd_req_valid_q;
  logic cons_req_valid_q;
  logic load_start;
  logic load_done;
  logic load_err;
  logic asm_start;
  logic asm_idle;
  logic mask_open;
  logic mask_pending;

  logic rd_seg;
  logic [EncSegBeatW-1:0] rd_index;
  logic [AxiDataW-1:0] rd_data;
  logic [1:0][CrcW-1:0] crc_bits;

  logic chunk_valid;
  logic chunk_buffer;
  logic [EncChunkW-1:0] chunk_index;
  logic chunk_last;
  logic [EncMaskBeat-1:0] chunk_u;
  logic written_valid;
  logic [1:0][EncChunks-1:0][EncMaskBeat-1:0] codeword;

  logic out_job_push_valid;
  logic out_job_push_ready;
  gal_enc_out_job_t out_job_push;
  logic out_job_valid;
  logic out_job_ready;
  gal_enc_out_job_t out_job;
  logic [1:0] unused_out_job_count;

  logic evt_push_valid;
  logic evt_push_ready;
  gal_enc_seg_evt_t evt_push;
  logic evt_valid;
  logic evt_ready;
  gal_enc_seg_evt_t evt;
  logic [2:0] unused_evt_count;

  logic release_valid;
  logic release_buffer;

  function automatic logic [ClogW-1:0] ceil_log2(input logic [EW-1:0] value);
    logic [EW-1:0] below;
    ceil_log2 = '0;
    below = value - EW'(1);
    for (int i = 0; i < EW; i++) begin
      if (below[i]) begin
        ceil_log2 = ClogW'(i + 1);
      end
    end
  endfunction

  // smallest T with T(T+1)/2 >= E, encoded from the edge of a thermometer of comparisons
  function automatic logic [EncRowW-1:0] rows_of(input logic [EW-1:0] e);
    logic [EncRowsMax:0] below;
    for (int t = 0; t < EncRowsMax; t++) begin
      below[t] = EW'(t * (t + 1) / 2) < e;
    end
    below[EncRowsMax] = 1'b0;
    rows_of = '0;
    for (int t = 0; t < EncRowsMax; t++) begin
      if (below[t] && !below[t+1]) begin
        rows_of = rows_of | EncRowW'(t + 1);
      end
    end
  endfunction

  assign abort_hit = host_enc_abort[ring_q];

  // front sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FRONT_IDLE;
      job_ready_q <= 1'b0;
      ring_q <= '0;
      src_addr_q <= '0;
      dst_addr_q <= '0;
      a_len_q <= '0;
      e_len_q <= '0;
      seg_q <= 1'b0;
      buffer_ptr_q <= 1'b0;
      fail_status_q <= STATUS_OK;
      rd_req_valid_q <= 1'b0;
      cons_req_valid_q <= 1'b0;
    end else begin
      if (rd_req_valid_q && dma_enc_rd_req_ready) begin
        rd_req_valid_q <= 1'b0;
      end
      if (cons_req_valid_q && cons_enc_req_ready) begin
        cons_req_valid_q <= 1'b0;
      end

      case (state_q)
        FRONT_IDLE: begin
          if (host_enc_job_valid && job_ready_q) begin
            job_ready_q <= 1'b0;
            ring_q <= host_enc_job.ring;
            src_addr_q <= host_enc_job.desc.src_addr[AxiAddrW-1:0];
            dst_addr_q <= host_enc_job.desc.dst_addr[AxiAddrW-1:0];
            a_len_q <= host_enc_job.desc.a_len[UciAW-1:0];
            e_len_q <= host_enc_job.desc.e_len[UciEW-1:0];
            state_q <= FRONT_SIZE;
          end else begin
            job_ready_q <= 1'b1;
          end
        end
        FRONT_SIZE:  state_q <= FRONT_LOG;
        FRONT_LOG:   state_q <= FRONT_BOUND;
        FRONT_BOUND: state_q <= FRONT_CODE;
        FRONT_CODE:  state_q <= FRONT_POST;

        FRONT_POST: begin
          if (out_job_push_ready) begin
            seg_q <= 1'b0;
            if (abort_hit) begin
              state_q <= FRONT_IDLE;
            end else begin
              state_q <= FRONT_FETCH;
              rd_req_valid_q <= 1'b1;
              cons_req_valid_q <= 1'b1;
            end
          end
        end

        FRONT_FETCH: begin
          if (load_done) begin
            if (load_err) begin
              fail_status_q <= STATUS_BUS_ERR;
              state_q <= FRONT_DRAIN;
            end else if (abort_hit) begin
              fail_status_q <= STATUS_ABORTED;
              state_q <= FRONT_DRAIN;
            end else begin
              state_q <= FRONT_SEG;
            end
          end
        end

        FRONT_SEG: begin
          if (abort_hit) begin
            fail_status_q <= STATUS_ABORTED;
            state_q <= FRONT_DRAIN;
          end else if (!busy_q[buffer_ptr_q] && asm_idle) begin
            state_q <= FRONT_RUN;
          end
        end

        FRONT_RUN: begin
          if (written_valid) begin
            state_q <= FRONT_EVENT;
          end
        end

        FRONT_EVENT: begin
          if (evt_push_ready) begin
            buffer_ptr_q <= !buffer_ptr_q;
            seg_q <= 1'b1;
            state_q <= (seg_q || !two_seg_q) ? FRONT_IDLE : FRONT_SEG;
          end
        end

        // the masks of the request still arrive before the store is opened again
        FRONT_DRAIN: begin
          if (!cons_req_valid_q && !mask_pending) begin
            state_q <= FRONT_FAIL;
          end
        end

        default: begin
          if (evt_push_ready) begin
            state_q <= FRONT_IDLE;
          end
        end
      endcase
    end
  end

  // code parameters, one step per state
  always_comb begin
    size_two_seg = (a_len_q >= UciAW'(1013))
        || ((a_len_q >= UciAW'(360)) && (e_len_q >= UciEW'(1088)));
    size_seg_len = size_two_seg ? UciAW'(({1'b0, a_len_q} + 12'd1) >> 1) : a_len_q;
    log_below = ((32'(e_seg_q) << 3) <= (32'(9) << (log_e_q - ClogW'(1))))
        && ((32'(k_q) << 4) < 9 * 32'(e_seg_q));
    code_n = (n1_q < n2_q) ? n1_q : n2_q;
    if (code_n > ClogW'(EncLogNMax)) begin
      code_n = ClogW'(EncLogNMax);
    end
    if (code_n < ClogW'(5)) begin
      code_n = ClogW'(5);
    end
    code_size = (EW + 1)'(1) << code_n;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      two_seg_q <= 1'b0;
      crc_long_q <= 1'b0;
      pc_count_q <= '0;
      rd_beats_q <= '0;
      seg_len_q <= '0;
      split_q <= '0;
      e_seg_q <= '0;
      k_q <= '0;
      log_e_q <= '0;
      log_k_q <= '0;
      n1_q <= '0;
      n2_q <= '0;
      pc_wm_q <= 1'b0;
      rows_q <= '0;
      n_log2_q <= '0;
      mode_q <= RM_REPETITION;
      parts_q <= '0;
      pad_q <= '0;
    end else begin
      case (state_q)
        FRONT_SIZE: begin
          two_seg_q <= size_two_seg;
          crc_long_q <= (a_len_q >= UciAW'(20));
          pc_count_q <= (a_len_q >= UciAW'(20)) ? 2'd0 : 2'd3;
          rd_beats_q <= DmaReqBeatsW'((a_len_q + UciAW'(AxiDataW - 1)) >> 7);
          seg_len_q <= size_seg_len;
          split_q <= size_two_seg ? (a_len_q >> 1) : a_len_q;
          e_seg_q <= EW'(size_two_seg ? (e_len_q >> 1) : e_len_q);
          k_q <= EncKW'(size_seg_len) + ((a_len_q >= UciAW'(20)) ? EncKW'(11) : EncKW'(6));
          parts_q <= PartW'((size_seg_len + UciAW'(AxiDataW - 1)) >> 7);
          pad_q <= 7'(-size_seg_len);
        end

        FRONT_LOG: begin
          log_e_q <= ceil_log2(e_seg_q);
          log_k_q <= ceil_log2(EW'(k_q));
          pc_wm_q <= !crc_long_q && (EW'(e_seg_q) + EW'(3) > EW'(k_q) + EW'(192));
          rows_q  <= rows_of(e_seg_q);
        end

        FRONT_BOUND: begin
          n1_q <= log_below ? (log_e_q - ClogW'(1)) : log_e_q;
          n2_q <= log_k_q + ClogW'(3);
        end

        FRONT_CODE: begin
          n_log2_q <= LogNW'(code_n);
          if ((EW + 1)'(e_seg_q) >= code_size) begin
            mode_q <= RM_REPETITION;
          end else if ((32'(k_q) << 4) <= 7 * 32'(e_seg_q)) begin
            mode_q <= RM_PUNCTURING;
          end else begin
            mode_q <= RM_SHORTENING;
          end
        end

        default: begin
        end
      endcase
    end
  end

  // buffer ownership
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if ((state_q == FRONT_SEG) && !abort_hit && !busy_q[buffer_ptr_q] && asm_idle
            && (buffer_ptr_q == 1'(b))) begin
          busy_q[b] <= 1'b1;
        end else if (release_valid && (release_buffer == 1'(b))) begin
          busy_q[b] <= 1'b0;
        end
      end
    end
  end

  assign load_start = (state_q == FRONT_POST) && out_job_push_ready && !abort_hit;
  assign mask_open = load_start;
  assign asm_start = (state_q == FRONT_SEG) && !abort_hit && !busy_q[buffer_ptr_q] && asm_idle;

  assign enc_host_job_ready = job_ready_q;
  assign enc_dma_rd_req_valid = rd_req_valid_q;
  assign enc_dma_rd_req.addr = src_addr_q;
  assign enc_dma_rd_req.beats = rd_beats_q;

  assign enc_cons_req_valid = cons_req_valid_q;
  assign enc_cons_req.n_log2 = n_log2_q;
  assign enc_cons_req.k = UciAW'(k_q);
  assign enc_cons_req.e = e_seg_q;
  assign enc_cons_req.mode = mode_q;
  assign enc_cons_req.pc_count = pc_count_q;
  assign enc_cons_req.pc_wm = pc_wm_q;

  gal_enc_load u_load (
      .clk                  (clk),
      .rst_n                (rst_n),
      .start_valid          (load_start),
      .start_a              (a_len_q),
      .start_split          (split_q),
      .start_seg_len        (seg_len_q),
      .start_two_seg        (two_seg_q),
      .start_crc_long       (crc_long_q),
      .dma_enc_rd_beat_valid(dma_enc_rd_beat_valid),
      .enc_dma_rd_beat_ready(enc_dma_rd_beat_ready),
      .dma_enc_rd_beat      (dma_enc_rd_beat),
      .done                 (load_done),
      .err                  (load_err),
      .rd_seg               (rd_seg),
      .rd_index             (rd_index),
      .rd_data              (rd_data),
      .crc_bits             (crc_bits)
  );

  gal_enc_asm u_asm (
      .clk                (clk),
      .rst_n              (rst_n),
      .start_valid        (asm_start),
      .start_n_log2       (n_log2_q),
      .start_parts        (parts_q),
      .start_pad          (pad_q),
      .start_seg          (seg_q),
      .start_buffer       (buffer_ptr_q),
      .start_crc_long     (crc_long_q),
      .idle               (asm_idle),
      .mask_open          (mask_open),
      .mask_pending       (mask_pending),
      .rd_seg             (rd_seg),
      .rd_index           (rd_index),
      .rd_data            (rd_data),
      .crc_bits           (crc_bits),
      .cons_enc_mask_valid(cons_enc_mask_valid),
      .enc_cons_mask_ready(enc_cons_mask_ready),
      .cons_enc_mask      (cons_enc_mask),
      .chunk_valid        (chunk_valid),
      .chunk_buffer       (chunk_buffer),
      .chunk_index        (chunk_index),
      .chunk_last         (chunk_last),
      .chunk_u            (chunk_u)
  );

  gal_enc_xform u_xform (
      .clk          (clk),
      .rst_n        (rst_n),
      .chunk_valid  (chunk_valid),
      .chunk_buffer (chunk_buffer),
      .chunk_index  (chunk_index),
      .chunk_last   (chunk_last),
      .chunk_u      (chunk_u),
      .written_valid(written_valid),
      .codeword     (codeword)
  );

  // hand-off to the output side
  assign out_job_push_valid = (state_q == FRONT_POST);
  assign out_job_push.dst_addr = dst_addr_q;
  assign out_job_push.e_uci = e_len_q;
  assign out_job_push.e_seg = e_seg_q;
  assign out_job_push.rows = rows_q;
  assign out_job_push.n_log2 = n_log2_q;
  assign out_job_push.mode = mode_q;
  assign out_job_push.two_seg = two_seg_q;
  assign out_job_push.ring = ring_q;
  assign out_job_push.skip = abort_hit;

  gal_fifo #(
      .Width($bits(gal_enc_out_job_t)),
      .Depth(2)
  ) u_job_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(out_job_push_valid),
      .push_ready(out_job_push_ready),
      .push_data (out_job_push),
      .pop_valid (out_job_valid),
      .pop_ready (out_job_ready),
      .pop_data  (out_job),
      .count     (unused_out_job_count)
  );

  assign evt_push_valid  = (state_q == FRONT_EVENT) || (state_q == FRONT_FAIL);
  assign evt_push.fail   = (state_q == FRONT_FAIL);
  assign evt_push.status = (state_q == FRONT_FAIL) ? fail_status_q : STATUS_OK;
  assign evt_push.buffer = buffer_ptr_q;
  assign evt_push.last   = (state_q == FRONT_FAIL) || seg_q || !two_seg_q;

  gal_fifo #(
      .Width($bits(gal_enc_seg_evt_t)),
      .Depth(4)
  ) u_evt_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(evt_push_valid),
      .push_ready(evt_push_ready),
      .push_data (evt_push),
      .pop_valid (evt_valid),
      .pop_ready (evt_ready),
      .pop_data  (evt),
      .count     (unused_evt_count)
  );

  gal_enc_out u_out (
      .clk                  (clk),
      .rst_n                (rst_n),
      .job_valid            (out_job_valid),
      .job_ready            (out_job_ready),
      .job                  (out_job),
      .evt_valid            (evt_valid),
      .evt_ready            (evt_ready),
      .evt                  (evt),
      .codeword             (codeword),
      .host_enc_abort       (host_enc_abort),
      .release_valid        (release_valid),
      .release_buffer       (release_buffer),
      .enc_dma_wr_req_valid (enc_dma_wr_req_valid),
      .dma_enc_wr_req_ready (dma_enc_wr_req_ready),
      .enc_dma_wr_req       (enc_dma_wr_req),
      .enc_dma_wr_beat_valid(enc_dma_wr_beat_valid),
      .dma_enc_wr_beat_ready(dma_enc_wr_beat_ready),
      .enc_dma_wr_beat      (enc_dma_wr_beat),
      .dma_enc_wr_rsp_valid (dma_enc_wr_rsp_valid),
      .enc_dma_wr_rsp_ready (enc_dma_wr_rsp_ready),
      .dma_enc_wr_rsp_err   (dma_enc_wr_rsp_err),
      .enc_host_done_valid  (enc_host_done_valid),
      .host_enc_done_ready  (host_enc_done_ready),
      .enc_host_done        (enc_host_done)
  );

endmodule
