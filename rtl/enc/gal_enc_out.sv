module gal_enc_out
  import gal_pkg::*;
#(
    localparam int unsigned Lanes = EncLanes,
    localparam int unsigned LaneW = $clog2(Lanes),
    localparam int unsigned OutLanes = 2 * Lanes,
    localparam int unsigned CountW = LaneW + 2,
    localparam int unsigned Groups = EncRowsMax / Lanes,
    localparam int unsigned GroupW = $clog2(Groups),
    localparam int unsigned PosW = EncLogNMax,
    localparam int unsigned LenW = EncRowW,
    localparam int unsigned Banks = 16,
    localparam int unsigned BankW = $clog2(Banks),
    localparam int unsigned BankBits = EncNMax / Banks,
    localparam int unsigned BankAddrW = PosW - BankW,
    localparam int unsigned FillW = $clog2(AxiDataW),
    localparam int unsigned ByteW = $clog2(AxiStrbW),
    localparam int unsigned BeatCountW = 8,
    localparam int unsigned FifoDepth = 4
) (
    input logic clk,
    input logic rst_n,

    input  logic             job_valid,
    output logic             job_ready,
    input  gal_enc_out_job_t job,

    input  logic             evt_valid,
    output logic             evt_ready,
    input  gal_enc_seg_evt_t evt,

    input logic [1:0][EncNMax-1:0] codeword,
    input logic [RingCount-1:0] host_enc_abort,

    output logic release_valid,
    output logic release_buffer,

    output logic             enc_dma_wr_req_valid,
    input  logic             dma_enc_wr_req_ready,
    output gal_dma_req_t     enc_dma_wr_req,
    output logic             enc_dma_wr_beat_valid,
    input  logic             dma_enc_wr_beat_ready,
    output gal_dma_wr_beat_t enc_dma_wr_beat,
    input  logic             dma_enc_wr_rsp_valid,
    output logic             enc_dma_wr_rsp_ready,
    input  logic             dma_enc_wr_rsp_err,

    output logic          enc_host_done_valid,
    input  logic          host_enc_done_ready,
    output gal_job_done_t enc_host_done
);

  typedef enum logic [2:0] {
    OUT_IDLE,
    OUT_TABLE,
    OUT_WAIT,
    OUT_RUN,
    OUT_PAD,
    OUT_FLUSH,
    OUT_KILL,
    OUT_RSP
  } out_state_e;

  typedef struct packed {
    logic [EncRowW-1:0] col;
    logic [EncRowW-2:0] row;
    logic [LaneW:0] first;
    logic [CountW-1:0] count;
    logic buffer;
    logic seg_end;
    logic job_end;
    logic pad;
  } group_cmd_t;

  // sub-block interleaver pattern
  localparam logic [4:0] SubBlock[32] = '{
      5'd0,
      5'd1,
      5'd2,
      5'd4,
      5'd3,
      5'd5,
      5'd6,
      5'd7,
      5'd8,
      5'd16,
      5'd9,
      5'd17,
      5'd10,
      5'd18,
      5'd11,
      5'd19,
      5'd12,
      5'd20,
      5'd13,
      5'd21,
      5'd14,
      5'd22,
      5'd15,
      5'd23,
      5'd24,
      5'd25,
      5'd26,
      5'd28,
      5'd27,
      5'd29,
      5'd30,
      5'd31
  };

  out_state_e state_q;
  gal_enc_out_job_t job_q;
  logic job_ready_q;
  logic evt_ready_q;
  logic evt_last_q;
  logic aborted_q;
  logic failed_q;
  logic wr_issued_q;
  logic wr_req_valid_q;
  logic rsp_ready_q;
  logic done_valid_q;
  gal_job_done_t done_q;
  logic [BeatCountW-1:0] beats_total_q;
  logic [BeatCountW-1:0] beats_pushed_q;
  logic [AxiStrbW-1:0] last_strb_q;
  logic [AxiStrbW-1:0] last_strb;
  logic [ByteW-1:0] last_byte;
  logic release_valid_q;
  logic release_buffer_q;
  logic seg_open_q;
  logic release_open;
  logic release_event;

  // row table: y position of the first cell of rows 0 to 31, by slot
  logic [Lanes-1:0][PosW-1:0] row_pos_q;
  logic [EncRowW-1:0] table_row_q;
  logic [EW-1:0] table_start_q;
  logic [EW-1:0] table_step_q;
  logic [EW-1:0] table_next;
  logic [PosW-1:0] pos_offset;
  logic [PosW-1:0] pos_mask;
  logic [EncRowW-2:0] last_row_q;
  logic [LenW-1:0] last_cells_q;

  // column walk
  logic [EncRowW-1:0] col_q;
  logic [EncRowW-2:0] row_q;
  logic [LenW-1:0] len_this_q;
  logic [LenW-1:0] len_next_q;
  logic buffer_q;
  logic seg_last_q;
  logic [1:0][EncRowW:0] probe_col;
  logic [1:0][LenW-1:0] probe_len;
  logic [LenW-1:0] rest;
  logic [LenW-1:0] take_next;
  logic [LaneW:0] take_first;
  logic [CountW-1:0] take_count;
  logic rest_long;
  logic next_done;
  logic seg_end;
  logic advance;
  logic issue;
  logic pad_needed;
  logic abort_hit;
  logic kill;
  logic pipe_empty;

  // slots: row lane of each slot and slot of each row lane
  logic [Lanes-1:0][LaneW-1:0] slot_lane_q;
  logic [Lanes-1:0][LaneW-1:0] lane_slot_q;
  logic [Banks-1:0] bank_taken_q;
  logic [GroupW-1:0] table_group;
  logic [1:0][LaneW-1:0] table_lane;
  logic [1:0][PosW-1:0] table_pos;
  logic [1:0][LaneW-1:0] table_slot;
  logic [1:0] table_live;

  logic [Lanes-1:0][GroupW-1:0] slot_group;
  logic [BankAddrW-1:0] group_step_base;
  logic [Lanes-1:0][BankAddrW-1:0] group_step;
  logic [Lanes-1:0][BankAddrW-1:0] group_offset;
  logic [Lanes-1:0][PosW-1:0] near_pos;
  logic [Lanes-1:0][PosW-1:0] far_pos;
  logic [EncNMax-1:0] read_source;
  logic [EncNMax-1:0] interleaved;
  logic [Banks-1:0][BankBits-1:0] bank_bits;
  logic [Lanes-1:0][BankAddrW-1:0] near_addr;
  logic [Lanes-1:0][BankAddrW-1:0] far_addr;
  logic [Lanes-1:0][BankAddrW-1:0] near_addr_step;
  logic [Lanes-1:0][BankAddrW-1:0] far_addr_step;
  logic [Lanes-1:0][LaneW-1:0] lane_near_reader;
  logic [Lanes-1:0][LaneW-1:0] lane_far_reader;
  logic [Lanes-1:0] slot_near_bit;
  logic [Lanes-1:0] slot_far_bit;
  logic [Lanes-1:0] row_near_bit;
  logic [Lanes-1:0] row_far_bit;
  logic [Lanes-1:0] near_rot;
  logic [OutLanes-1:0] far_shift;
  logic [Lanes-1:0] near_step;
  logic [OutLanes-1:0] far_step;
  logic [OutLanes-1:0] lane_bit;
  logic [OutLanes-1:0] lane_valid;

  logic s1_valid;
  group_cmd_t s1_cmd;
  logic s2_valid;
  logic s2_buffer;
  logic s2_seg_end;
  logic s2_job_end;
  logic s2_pad;
  logic [BankW-1:0] s2_turn;
  logic [LaneW-1:0] s2_row;
  logic [LaneW:0] s2_first;
  logic [CountW-1:0] s2_count;
  logic [Lanes-1:0][BankAddrW-1:0] s2_near;
  logic [Lanes-1:0][BankAddrW-1:0] s2_far;
  logic s3_valid;
  logic s3_buffer;
  logic s3_seg_end;
  logic s3_job_end;
  logic s3_pad;
  logic [BankW-1:0] s3_turn;
  logic [LaneW-1:0] s3_row;
  logic [LaneW:0] s3_first;
  logic [CountW-1:0] s3_count;
  logic [Lanes-1:0] s3_near;
  logic [Lanes-1:0] s3_far;
  logic s4_valid;
  logic s4_job_end;
  logic [OutLanes-1:0] s4_bits;
  logic [CountW-1:0] s4_count;

  // packer
  logic [AxiDataW-1:0] pack_q;
  logic [FillW-1:0] fill_q;
  logic flush_q;
  logic [AxiDataW+OutLanes-1:0] pack_sum;
  logic [FillW+1:0] pack_total;
  logic push_valid;
  logic push_ready;
  gal_dma_wr_beat_t push_beat;
  gal_dma_wr_beat_t fifo_beat;
  logic [$clog2(FifoDepth+1)-1:0] unused_fifo_count;

  assign abort_hit = host_enc_abort[job_q.ring];
  assign kill = job_q.skip || aborted_q || failed_q || abort_hit;
  assign advance = push_ready;
  assign pipe_empty = !s1_valid && !s2_valid && !s3_valid && !s4_valid && !flush_q;
  assign pad_needed = job_q.two_seg && job_q.e_uci[0];

  // byte enables of the last beat
  assign last_byte = ByteW'((job.e_uci - UciEW'(1)) >> 3);

  always_comb begin
    for (int i = 0; i < AxiStrbW; i++) begin
      last_strb[i] = (ByteW'(i) <= last_byte);
    end
  end

  // a killed segment that was being output gives its buffer back once the pipeline is empty
  assign release_open = (state_q == OUT_KILL) && pipe_empty && seg_open_q;
  assign release_event = (state_q == OUT_KILL) && pipe_empty && !seg_open_q && evt_valid
      && evt_ready_q && !evt.fail;

  // length of two columns ahead of the walk, or of columns 0 and 1 before it starts
  always_comb begin
    probe_col[0] = (state_q == OUT_RUN) ? ((EncRowW + 1)'(col_q) + (EncRowW + 1)'(2)) : '0;
    probe_col[1] = (state_q == OUT_RUN) ? ((EncRowW + 1)'(col_q) + (EncRowW + 1)'(3)) : 'd1;
    for (int p = 0; p < 2; p++) begin
      if (probe_col[p] >= (EncRowW + 1)'(job_q.rows)) begin
        probe_len[p] = '0;
      end else begin
        probe_len[p] = LenW'((EncRowW + 1)'(job_q.rows) - probe_col[p]);
        if (probe_len[p] > LenW'(last_row_q)) begin
          probe_len[p] = LenW'(last_row_q);
        end
        if (LenW'(probe_col[p]) < last_cells_q) begin
          probe_len[p] = probe_len[p] + LenW'(1);
        end
      end
    end
  end

  // cells of this cycle: the rest of this column, then the head of the next one
  always_comb begin
    rest = len_this_q - LenW'(row_q);
    rest_long = (rest > LenW'(Lanes));
    take_next = (len_next_q > LenW'(Lanes)) ? LenW'(Lanes) : len_next_q;
    if (rest_long) begin
      take_first = (LaneW + 1)'(Lanes);
      take_count = CountW'(Lanes);
      next_done  = 1'b0;
    end else begin
      take_first = (LaneW + 1)'(rest);
      take_count = CountW'(rest + take_next);
      next_done  = (take_next == len_next_q);
    end
    seg_end = next_done && (probe_len[0] == '0);
  end

  assign issue = advance && !kill && ((state_q == OUT_RUN) || (state_q == OUT_PAD));

  // job control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= OUT_IDLE;
      job_q <= '0;
      job_ready_q <= 1'b0;
      evt_ready_q <= 1'b0;
      evt_last_q <= 1'b0;
      aborted_q <= 1'b0;
      failed_q <= 1'b0;
      wr_issued_q <= 1'b0;
      wr_req_valid_q <= 1'b0;
      rsp_ready_q <= 1'b0;
      done_valid_q <= 1'b0;
      done_q <= '0;
      beats_total_q <= '0;
      last_strb_q <= '0;
      col_q <= '0;
      row_q <= '0;
      len_this_q <= '0;
      len_next_q <= '0;
      buffer_q <= 1'b0;
      seg_last_q <= 1'b0;
      seg_open_q <= 1'b0;
      table_row_q <= '0;
      table_start_q <= '0;
      table_step_q <= '0;
      last_row_q <= '0;
      last_cells_q <= '0;
    end else begin
      job_ready_q <= (state_q == OUT_IDLE) && !done_valid_q;
      evt_ready_q <= 1'b0;
      if ((state_q != OUT_IDLE) && abort_hit) begin
        aborted_q <= 1'b1;
      end
      if (wr_req_valid_q && dma_enc_wr_req_ready) begin
        wr_req_valid_q <= 1'b0;
      end
      if (done_valid_q && host_enc_done_ready) begin
        done_valid_q <= 1'b0;
      end

      case (state_q)
        OUT_IDLE: begin
          if (job_valid && job_ready_q) begin
            job_ready_q <= 1'b0;
            job_q <= job;
            evt_last_q <= 1'b0;
            aborted_q <= job.skip || host_enc_abort[job.ring];
            failed_q <= 1'b0;
            wr_issued_q <= 1'b0;
            beats_total_q <= BeatCountW'(((AxiDataW - 1) + 32'(job.e_uci)) >> 7);
            last_strb_q <= last_strb;
            table_row_q <= '0;
            table_start_q <= '0;
            table_step_q <= EW'(job.rows);
            last_row_q <= '0;
            last_cells_q <= '0;
            state_q <= job.skip ? OUT_KILL : OUT_TABLE;
          end
        end

        OUT_TABLE: begin
          table_row_q   <= table_row_q + EncRowW'(2);
          table_start_q <= table_start_q + (table_step_q << 1) - EW'(1);
          table_step_q  <= table_step_q - EW'(2);
          if (table_live[1] && (table_next < job_q.e_seg)) begin
            last_row_q   <= table_row_q[EncRowW-2:0] + (EncRowW - 1)'(1);
            last_cells_q <= LenW'(job_q.e_seg - table_next);
          end else if (table_live[0] && (table_start_q < job_q.e_seg)) begin
            last_row_q   <= table_row_q[EncRowW-2:0];
            last_cells_q <= LenW'(job_q.e_seg - table_start_q);
          end
          if (kill) begin
            state_q <= OUT_KILL;
          end else if ((table_row_q + EncRowW'(2) >= job_q.rows)
                       && (table_row_q + EncRowW'(2) >= EncRowW'(Lanes))) begin
            state_q <= OUT_WAIT;
          end
        end

        OUT_WAIT: begin
          if (kill) begin
            state_q <= OUT_KILL;
          end else if (evt_valid && !evt_ready_q) begin
            evt_ready_q <= 1'b1;
            evt_last_q  <= evt.last;
            if (evt.fail) begin
              failed_q <= 1'b1;
              done_q.status <= evt.status;
              state_q <= OUT_KILL;
            end else begin
              buffer_q <= evt.buffer;
              seg_last_q <= evt.last;
              seg_open_q <= 1'b1;
              col_q <= '0;
              row_q <= '0;
              len_this_q <= probe_len[0];
              len_next_q <= probe_len[1];
              state_q <= OUT_RUN;
              if (!wr_issued_q) begin
                wr_issued_q <= 1'b1;
                wr_req_valid_q <= 1'b1;
              end
            end
          end
        end

        OUT_RUN: begin
          if (kill) begin
            state_q <= OUT_KILL;
          end else if (issue) begin
            if (rest_long) begin
              row_q <= row_q + (EncRowW - 1)'(Lanes);
            end else if (!next_done) begin
              col_q <= col_q + EncRowW'(1);
              row_q <= (EncRowW - 1)'(take_next);
              len_this_q <= len_next_q;
              len_next_q <= probe_len[0];
            end else begin
              col_q <= col_q + EncRowW'(2);
              row_q <= '0;
              len_this_q <= probe_len[0];
              len_next_q <= probe_len[1];
            end
            if (seg_end) begin
              seg_open_q <= 1'b0;
              if (!seg_last_q) begin
                state_q <= OUT_WAIT;
              end else begin
                state_q <= pad_needed ? OUT_PAD : OUT_FLUSH;
              end
            end
          end
        end

        OUT_PAD: begin
          if (kill) begin
            state_q <= OUT_KILL;
          end else if (issue) begin
            state_q <= OUT_FLUSH;
          end
        end

        OUT_FLUSH: begin
          if (kill) begin
            state_q <= OUT_KILL;
          end else if (pipe_empty && (beats_pushed_q == beats_total_q)) begin
            state_q <= OUT_RSP;
            rsp_ready_q <= 1'b1;
          end
        end

        // stop, then take the rest of the job's segments and fill the issued write
        OUT_KILL: begin
          if (release_open) begin
            seg_open_q <= 1'b0;
          end else if (pipe_empty) begin
            if (!evt_last_q) begin
              if (evt_valid && !evt_ready_q) begin
                evt_ready_q <= 1'b1;
                evt_last_q  <= evt.last;
                if (evt.fail) begin
                  failed_q <= 1'b1;
                  done_q.status <= evt.status;
                end
              end
            end else if (beats_pushed_q == beats_total_q || !wr_issued_q) begin
              if (wr_issued_q) begin
                state_q <= OUT_RSP;
                rsp_ready_q <= 1'b1;
              end else begin
                state_q <= OUT_IDLE;
                done_valid_q <= 1'b1;
                done_q.ring <= job_q.ring;
                done_q.hit_count <= '0;
                done_q.status <= (aborted_q || abort_hit) ? STATUS_ABORTED :
                    (failed_q ? done_q.status : STATUS_OK);
              end
            end
          end
        end

        default: begin
          if (dma_enc_wr_rsp_valid && rsp_ready_q) begin
            rsp_ready_q <= 1'b0;
            state_q <= OUT_IDLE;
            done_valid_q <= 1'b1;
            done_q.ring <= job_q.ring;
            done_q.hit_count <= '0;
            if (aborted_q || abort_hit) begin
              done_q.status <= STATUS_ABORTED;
            end else if (failed_q) begin
              done_q.status <= done_q.status;
            end else if (dma_enc_wr_rsp_err) begin
              done_q.status <= STATUS_BUS_ERR;
            end else begin
              done_q.status <= STATUS_OK;
            end
          end
        end
      endcase

      // a skipped job expects no segment
      if ((state_q == OUT_IDLE) && job_valid && job_ready_q && job.skip) begin
        evt_last_q <= 1'b1;
      end
    end
  end

  // bit selection as an offset on the position in y
  assign pos_offset = (job_q.mode == RM_PUNCTURING) ?
      PosW'((EW'(1) << job_q.n_log2) - job_q.e_seg) : '0;
  assign pos_mask = PosW'((EW'(1) << job_q.n_log2) - EW'(1));

  // Two rows per cycle, the even one first. Every row of residue l mod 32 starts on the same
  // position mod 16, and rows 0 to 31 cover each residue mod 16 exactly twice, so each row lane
  // gets one of the two slots of its bank. Rows past T keep the quadratic so that rows 0 to 31
  // are always complete.
  assign table_next = table_start_q + table_step_q;

  always_comb begin
    table_group = table_row_q[EncRowW-2:LaneW];
    for (int h = 0; h < 2; h++) begin
      table_lane[h] = {table_row_q[LaneW-1:1], 1'(h)};
      table_pos[h]  = (PosW'((h == 0) ? table_start_q : table_next) + pos_offset) & pos_mask;
      table_live[h] = (EncRowW'({table_row_q[EncRowW-1:1], 1'(h)}) < job_q.rows);
    end
    if (table_group == '0) begin
      table_slot[0] = {table_pos[0][BankW-1:0], bank_taken_q[table_pos[0][BankW-1:0]]};
      table_slot[1] = {
        table_pos[1][BankW-1:0],
        bank_taken_q[table_pos[1][BankW-1:0]]
          || (table_pos[1][BankW-1:0] == table_pos[0][BankW-1:0])
      };
    end else begin
      table_slot[0] = lane_slot_q[table_lane[0]];
      table_slot[1] = lane_slot_q[table_lane[1]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_taken_q <= '0;
    end else if (state_q == OUT_IDLE) begin
      bank_taken_q <= '0;
    end else if ((state_q == OUT_TABLE) && (table_group == '0)) begin
      bank_taken_q[table_pos[0][BankW-1:0]] <= 1'b1;
      bank_taken_q[table_pos[1][BankW-1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == OUT_TABLE) && (table_group == '0)) begin
      for (int h = 0; h < 2; h++) begin
        row_pos_q[table_slot[h]]   <= table_pos[h];
        lane_slot_q[table_lane[h]] <= table_slot[h];
        slot_lane_q[table_slot[h]] <= table_lane[h];
      end
    end
  end

  // stage 1: cycle command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
    end else if (advance) begin
      s1_valid <= issue;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && issue) begin
      s1_cmd.col <= col_q;
      s1_cmd.row <= row_q;
      s1_cmd.first <= (state_q == OUT_PAD) ? '0 : take_first;
      s1_cmd.count <= (state_q == OUT_PAD) ? CountW'(1) : take_count;
      s1_cmd.buffer <= buffer_q;
      s1_cmd.pad <= (state_q == OUT_PAD);
      s1_cmd.seg_end <= (state_q == OUT_RUN) && seg_end;
      s1_cmd.job_end <= (state_q == OUT_PAD) || (seg_end && seg_last_q && !pad_needed);
    end
  end

  // stage 2: slot positions in this column (row of the slot's residue) and in the next (row 0 to 31)
  // Row r + 32g starts g (2T - 2r - 31) bank words after row r, modulo 1,024 positions, so only
  // rows 0 to 31 are stored.
  assign group_step_base = BankAddrW'({job_q.rows, 1'b0} - (EncRowW + 1)'(31));

  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      slot_group[k] = s1_cmd.row[EncRowW-2:LaneW] + GroupW'(slot_lane_q[k] < s1_cmd.row[LaneW-1:0]);
      group_step[k] = group_step_base - BankAddrW'({slot_lane_q[k], 1'b0});
      group_offset[k] = (slot_group[k][0] ? group_step[k] : '0)
          + (slot_group[k][1] ? (group_step[k] << 1) : '0);
      near_pos[k] = (row_pos_q[k] + PosW'(s1_cmd.col) + PosW'({group_offset[k], BankW'(0)}))
          & pos_mask;
      far_pos[k] = (row_pos_q[k] + PosW'(s1_cmd.col) + PosW'(1)) & pos_mask;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && s1_valid) begin
      s2_buffer <= s1_cmd.buffer;
      s2_seg_end <= s1_cmd.seg_end;
      s2_job_end <= s1_cmd.job_end;
      s2_pad <= s1_cmd.pad;
      s2_turn <= s1_cmd.col[BankW-1:0];
      s2_row <= s1_cmd.row[LaneW-1:0];
      s2_first <= s1_cmd.first;
      s2_count <= s1_cmd.count;
      for (int k = 0; k < Lanes; k++) begin
        s2_near[k] <= near_pos[k][PosW-1:BankW];
        s2_far[k]  <= far_pos[k][PosW-1:BankW];
      end
    end
  end

  // stage 3: codeword read through the sub-block interleaver of the job's code size
  // Reader p always reads bank p/2 of y (position mod 16). Column c moves slot k to bank k/2 + c,
  // so the slot addresses are turned by 2c on the way to the readers, and by 2c + 2 for the next
  // column.
  assign read_source = codeword[s2_buffer];

  always_comb begin
    interleaved = '0;
    for (int n = 5; n <= EncLogNMax; n++) begin
      if (job_q.n_log2 == LogNW'(n)) begin
        for (int m = 0; m < (1 << n); m++) begin
          interleaved[m] = read_source[(int'(SubBlock[m>>(n-5)])<<(n-5))|(m&((1<<(n-5))-1))];
        end
      end
    end
    for (int b = 0; b < Banks; b++) begin
      for (int u = 0; u < BankBits; u++) begin
        bank_bits[b][u] = interleaved[u*Banks+b];
      end
    end
    near_addr = s2_near;
    for (int p = 0; p < Lanes; p++) begin
      far_addr[p] = s2_far[(p+Lanes-2)%Lanes];
    end
    for (int s = 0; s < BankW; s++) begin
      near_addr_step = near_addr;
      far_addr_step  = far_addr;
      for (int p = 0; p < Lanes; p++) begin
        if (s2_turn[s]) begin
          near_addr[p] = near_addr_step[(p+Lanes-(2<<s))%Lanes];
          far_addr[p]  = far_addr_step[(p+Lanes-(2<<s))%Lanes];
        end
      end
    end
    for (int p = 0; p < Lanes; p++) begin
      slot_near_bit[p] = bank_bits[p/2][near_addr[p]];
      slot_far_bit[p]  = bank_bits[p/2][far_addr[p]];
    end
  end

  always_ff @(posedge clk) begin
    if (advance && s2_valid) begin
      s3_buffer <= s2_buffer;
      s3_seg_end <= s2_seg_end;
      s3_job_end <= s2_job_end;
      s3_pad <= s2_pad;
      s3_turn <= s2_turn;
      s3_row <= s2_row;
      s3_first <= s2_first;
      s3_count <= s2_count;
      s3_near <= slot_near_bit;
      s3_far <= slot_far_bit;
    end
  end

  // stage 4: back to row lanes, then both columns into output order
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      lane_near_reader[l] = lane_slot_q[l] + LaneW'({s3_turn, 1'b0});
      lane_far_reader[l] = lane_near_reader[l] + LaneW'(2);
      row_near_bit[l] = s3_near[lane_near_reader[l]];
      row_far_bit[l] = s3_far[lane_far_reader[l]];
    end
    near_rot = row_near_bit;
    for (int s = 0; s < LaneW; s++) begin
      near_step = near_rot;
      for (int j = 0; j < Lanes; j++) begin
        if (s3_row[s]) begin
          near_rot[j] = near_step[(j+(1<<s))%Lanes];
        end
      end
    end
    far_shift = OutLanes'(row_far_bit);
    for (int s = 0; s <= LaneW; s++) begin
      far_step = far_shift;
      if (s3_first[s]) begin
        far_shift = far_step << (1 << s);
      end
    end
    for (int j = 0; j < OutLanes; j++) begin
      if ((LaneW + 1)'(j) < s3_first && j < Lanes) begin
        lane_bit[j] = near_rot[j%Lanes];
      end else begin
        lane_bit[j] = far_shift[j];
      end
      lane_valid[j] = (CountW'(j) < s3_count) && !s3_pad;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && s3_valid) begin
      s4_bits    <= lane_bit & lane_valid;
      s4_count   <= s3_count;
      s4_job_end <= s3_job_end;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q  <= 1'b0;
      release_buffer_q <= 1'b0;
    end else begin
      release_valid_q <= 1'b0;
      if (advance && s3_valid && s3_seg_end) begin
        release_valid_q  <= 1'b1;
        release_buffer_q <= s3_buffer;
      end else if (release_open) begin
        release_valid_q  <= 1'b1;
        release_buffer_q <= buffer_q;
      end else if (release_event) begin
        release_valid_q  <= 1'b1;
        release_buffer_q <= evt.buffer;
      end
    end
  end

  // packer
  assign pack_sum   = (AxiDataW + OutLanes)'(pack_q) | ((AxiDataW + OutLanes)'(s4_bits) << fill_q);
  assign pack_total = (FillW + 2)'(fill_q) + (FillW + 2)'(s4_count);

  always_comb begin
    push_valid = 1'b0;
    push_beat = '0;
    push_beat.last = (beats_pushed_q + BeatCountW'(1) == beats_total_q);
    if (s4_valid && !kill && (pack_total >= (FillW + 2)'(AxiDataW))) begin
      push_valid = 1'b1;
      push_beat.data = pack_sum[AxiDataW-1:0];
      push_beat.strb = push_beat.last ? last_strb_q : '1;
    end else if (flush_q && !kill) begin
      // zeros past the final coded bit
      push_valid = (fill_q != '0);
      for (int i = 0; i < AxiDataW; i++) begin
        push_beat.data[i] = pack_q[i] && ((FillW + 1)'(i) < (FillW + 1)'(fill_q));
      end
      push_beat.strb = push_beat.last ? last_strb_q : '1;
    end else if ((state_q == OUT_KILL) && pipe_empty && evt_last_q && wr_issued_q
                 && (beats_pushed_q != beats_total_q)) begin
      // a killed job still owes the beats of its write, sent with no byte enabled
      push_valid = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_q <= '0;
      fill_q <= '0;
      flush_q <= 1'b0;
      beats_pushed_q <= '0;
    end else if (state_q == OUT_IDLE) begin
      pack_q <= '0;
      fill_q <= '0;
      flush_q <= 1'b0;
      beats_pushed_q <= '0;
    end else if (advance) begin
      if (push_valid) begin
        beats_pushed_q <= beats_pushed_q + BeatCountW'(1);
      end
      if (kill) begin
        flush_q <= 1'b0;
      end else if (s4_valid) begin
        if (pack_total >= (FillW + 2)'(AxiDataW)) begin
          pack_q <= AxiDataW'(pack_sum >> AxiDataW);
          fill_q <= FillW'(pack_total - (FillW + 2)'(AxiDataW));
        end else begin
          pack_q <= pack_sum[AxiDataW-1:0];
          fill_q <= FillW'(pack_total);
        end
        flush_q <= s4_job_end;
      end else if (flush_q) begin
        flush_q <= 1'b0;
        pack_q  <= '0;
        fill_q  <= '0;
      end
    end
  end

  gal_fifo #(
      .Width($bits(gal_dma_wr_beat_t)),
      .Depth(FifoDepth)
  ) u_beat_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid && advance),
      .push_ready(push_ready),
      .push_data (push_beat),
      .pop_valid (enc_dma_wr_beat_valid),
      .pop_ready (dma_enc_wr_beat_ready),
      .pop_data  (fifo_beat),
      .count     (unused_fifo_count)
  );

  // the fifo store has no reset, so last is gated with the valid
  always_comb begin
    enc_dma_wr_beat      = fifo_beat;
    enc_dma_wr_beat.last = enc_dma_wr_beat_valid && fifo_beat.last;
  end

  assign job_ready = job_ready_q;
  assign evt_ready = evt_ready_q;
  assign release_valid = release_valid_q;
  assign release_buffer = release_buffer_q;
  assign enc_dma_wr_req_valid = wr_req_valid_q;
  assign enc_dma_wr_req.addr = job_q.dst_addr;
  assign enc_dma_wr_req.beats = DmaReqBeatsW'(beats_total_q);
  assign enc_dma_wr_rsp_ready = rsp_ready_q;
  assign enc_host_done_valid = done_valid_q;
  assign enc_host_done = done_q;

endmodule
