module gal_dma_rd
  import gal_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic run,

    input  logic           [DmaRdChannels-1:0] burst_valid,
    input  gal_dma_burst_t [DmaRdChannels-1:0] burst,
    output logic           [DmaRdChannels-1:0] burst_take,
    output logic           [DmaRdChannels-1:0] burst_part,

    output logic [  AxiIdW-1:0] m_axi_arid,
    output logic [AxiAddrW-1:0] m_axi_araddr,
    output logic [ AxiLenW-1:0] m_axi_arlen,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    input  logic [  AxiIdW-1:0] m_axi_rid,
    input  logic [AxiDataW-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready,

    output logic              [DmaRdChannels-1:0] out_valid,
    input  logic              [DmaRdChannels-1:0] out_ready,
    output gal_dma_buf_beat_t [DmaRdChannels-1:0] out_beat
);

  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned OrderDepth = DmaPages;
  localparam int unsigned OrderCountW = $clog2(OrderDepth + 1);
  localparam int unsigned ReserveW = $clog2(DmaRdChannels + 1);

  typedef struct packed {
    logic [DmaBurstW-1:0] beats;
    logic [GatherLaneIdxW-1:0] tail_lanes;
    logic req_last;
    logic [DmaPageIdxW-1:0] second;
  } burst_meta_t;

  // pages, and bursts by their first page
  logic              [      DmaPages-1:0]                    busy_q;
  burst_meta_t       [      DmaPages-1:0]                    meta_q;
  logic              [      DmaPages-1:0][    DmaBurstW-1:0] written_q;
  logic              [      DmaPages-1:0][ DmaPageBeats-1:0] err_q;
  logic              [ DmaPageCountW-1:0]                    free_q;
  logic              [  DmaTagCountW-1:0]                    tags_q;
  logic              [ DmaRdChannels-1:0][DmaPageCountW-1:0] held_q;

  // reservation
  logic              [ DmaRdChannels-1:0]                    channel_idle;
  logic              [      ReserveW-1:0]                    idle_count;
  logic              [ DmaRdChannels-1:0][     ReserveW-1:0] reserve;
  logic              [ DmaRdChannels-1:0]                    room_one;
  logic              [ DmaRdChannels-1:0]                    room_two;
  logic              [ DmaRdChannels-1:0]                    burst_long;
  logic              [   DmaPageIdxW-1:0]                    page_low;
  logic              [   DmaPageIdxW-1:0]                    page_high;

  // address issue
  logic              [ DmaRdChannels-1:0]                    issue_request;
  logic                                                      issue_valid;
  logic              [    DmaRdChanW-1:0]                    issue_channel;
  logic                                                      issue;
  logic                                                      issue_two;
  logic                                                      issue_part;
  gal_dma_burst_t                                            issue_burst;
  logic              [     DmaBurstW-1:0]                    issue_beats;
  logic                                                      ar_valid_q;
  logic              [   DmaPageIdxW-1:0]                    ar_page_q;
  logic              [  DmaBeatAddrW-1:0]                    ar_beat_addr_q;
  logic              [       AxiLenW-1:0]                    ar_len_q;

  // order of bursts per channel
  logic              [ DmaRdChannels-1:0]                    order_push;
  logic              [ DmaRdChannels-1:0]                    order_push_ready;
  logic              [ DmaRdChannels-1:0]                    order_pop;
  logic              [ DmaRdChannels-1:0]                    order_valid;
  logic              [ DmaRdChannels-1:0][  DmaPageIdxW-1:0] order_page;
  logic              [ DmaRdChannels-1:0][  OrderCountW-1:0] unused_order_count;

  // read data
  logic                                                      r_valid_q;
  logic              [        AxiIdW-1:0]                    r_id_q;
  logic              [      AxiDataW-1:0]                    r_data_q;
  logic                                                      r_err_q;
  logic                                                      r_fire;
  logic              [   DmaPageIdxW-1:0]                    r_first;
  logic              [     DmaBurstW-1:0]                    r_count;
  logic              [   DmaPageIdxW-1:0]                    r_page;
  logic                                                      r_done;
  logic              [   DmaBufAddrW-1:0]                    buf_wr_addr;

  // delivery, from the head burst of every channel
  logic              [ DmaRdChannels-1:0]                    head_valid_q;
  logic              [ DmaRdChannels-1:0][  DmaPageIdxW-1:0] head_first_q;
  burst_meta_t       [ DmaRdChannels-1:0]                    head_meta_q;
  logic              [ DmaRdChannels-1:0][    DmaBurstW-1:0] read_q;
  logic              [ DmaRdChannels-1:0][    DmaBurstW-1:0] avail_q;
  logic              [ DmaRdChannels-1:0][  DmaPageIdxW-1:0] head_page;
  logic              [ DmaRdChannels-1:0]                    head_load;
  logic              [ DmaRdChannels-1:0]                    head_final;
  logic              [ DmaRdChannels-1:0]                    head_err;
  logic              [ DmaRdChannels-1:0]                    r_hit;
  logic              [ DmaRdChannels-1:0]                    r_hit_load;
  logic              [ DmaRdChannels-1:0]                    deliver_request;
  logic              [ DmaRdChannels-1:0]                    deliver_here;
  logic                                                      deliver_valid;
  logic              [    DmaRdChanW-1:0]                    deliver_channel;
  logic                                                      deliver;
  logic              [   DmaPageIdxW-1:0]                    deliver_page;
  logic                                                      deliver_done;
  logic              [   DmaPageIdxW-1:0]                    deliver_first;
  logic                                                      release_one;
  logic              [ DmaRdChannels-1:0]                    channel_taken;
  logic              [ DmaRdChannels-1:0]                    channel_given;
  logic                                                      release_two;
  logic              [   DmaBufAddrW-1:0]                    buf_rd_addr;
  logic              [      AxiDataW-1:0]                    buf_rd_data;
  logic                                                      pipe_valid_q;
  logic              [    DmaRdChanW-1:0]                    pipe_channel_q;
  logic                                                      pipe_last_q;
  logic                                                      pipe_err_q;
  logic              [GatherLaneIdxW-1:0]                    pipe_lanes_q;
  logic              [ DmaRdChannels-1:0]                    out_push;
  logic              [ DmaRdChannels-1:0]                    unused_out_push_ready;
  logic              [ DmaRdChannels-1:0][    OutCountW-1:0] out_count;
  gal_dma_buf_beat_t                                         pipe_beat;

  // page reservation
  always_comb begin
    idle_count = '0;
    for (int channel = 0; channel < DmaRdChannels; channel++) begin
      channel_idle[channel] = (held_q[channel] == '0);
      idle_count = idle_count + ReserveW'(channel_idle[channel]);
    end
  end

  // every channel holding no page keeps one free page in reserve, so a stalled client cannot
  // block the others. a second page is taken only while a page is left for every free tag.
  always_comb begin
    for (int channel = 0; channel < DmaRdChannels; channel++) begin
      reserve[channel] = idle_count - ReserveW'(channel_idle[channel]);
      room_one[channel] = free_q > DmaPageCountW'(reserve[channel]);
      room_two[channel] = free_q > DmaPageCountW'(reserve[channel]) + DmaPageCountW'(tags_q);
      burst_long[channel] = burst[channel].beats > DmaBurstW'(DmaPageBeats);
      issue_request[channel] = burst_valid[channel] && order_push_ready[channel] &&
          (tags_q != '0) && room_one[channel];
    end
  end

  // lowest and highest free page, distinct whenever two are free
  always_comb begin
    page_low  = '0;
    page_high = '0;
    for (int page = DmaPages - 1; page >= 0; page--) begin
      if (!busy_q[page]) begin
        page_low = DmaPageIdxW'(page);
      end
    end
    for (int page = 0; page < DmaPages; page++) begin
      if (!busy_q[page]) begin
        page_high = DmaPageIdxW'(page);
      end
    end
  end

  gal_dma_arb #(
      .Count(DmaRdChannels)
  ) u_issue_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (issue_request),
      .advance    (issue),
      .grant_valid(issue_valid),
      .grant_index(issue_channel)
  );

  assign issue = issue_valid && (!ar_valid_q || m_axi_arready);
  assign issue_burst = burst[issue_channel];
  assign issue_two = burst_long[issue_channel] && room_two[issue_channel];
  assign issue_part = burst_long[issue_channel] && !room_two[issue_channel];
  assign issue_beats = issue_part ? DmaBurstW'(DmaPageBeats) : issue_burst.beats;

  always_comb begin
    burst_take = '0;
    burst_part = '0;
    order_push = '0;
    if (issue) begin
      burst_take[issue_channel] = 1'b1;
      burst_part[issue_channel] = issue_part;
      order_push[issue_channel] = 1'b1;
    end
  end

  // address channel, the id is the first page of the burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (issue) begin
      ar_valid_q <= 1'b1;
    end else if (m_axi_arready) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      ar_page_q <= page_low;
      ar_beat_addr_q <= issue_burst.beat_addr;
      ar_len_q <= AxiLenW'(issue_beats - 1'b1);
    end
  end

  assign m_axi_arvalid = ar_valid_q;
  assign m_axi_arid = AxiIdW'(ar_page_q);
  assign m_axi_araddr = {ar_beat_addr_q, 4'h0};
  assign m_axi_arlen = ar_len_q;

  // burst order per channel
  for (genvar channel = 0; channel < DmaRdChannels; channel++) begin : g_order
    gal_fifo #(
        .Width(DmaPageIdxW),
        .Depth(OrderDepth)
    ) u_order (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(order_push[channel]),
        .push_ready(order_push_ready[channel]),
        .push_data (page_low),
        .pop_valid (order_valid[channel]),
        .pop_ready (order_pop[channel]),
        .pop_data  (order_page[channel]),
        .count     (unused_order_count[channel])
    );
  end

  // read data is registered at the port and always accepted
  assign m_axi_rready = run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= m_axi_rvalid && run;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid) begin
      r_id_q   <= m_axi_rid;
      r_data_q <= m_axi_rdata;
      r_err_q  <= m_axi_rresp[1];
    end
  end

  // okay and exokay are treated alike
  logic unused_r_fields;
  assign unused_r_fields = m_axi_rresp[0];

  assign r_fire = r_valid_q;
  assign r_first = DmaPageIdxW'(r_id_q);
  assign r_count = written_q[r_first];
  assign r_page = r_count[DmaPageBeatIdxW] ? meta_q[r_first].second : r_first;
  assign r_done = r_fire && ((r_count + 1'b1) == meta_q[r_first].beats);
  assign buf_wr_addr = {r_page, r_count[DmaPageBeatIdxW-1:0]};

  gal_ram_1r1w #(
      .Width(AxiDataW),
      .Depth(DmaBufDepth)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (r_fire),
      .wr_addr(buf_wr_addr),
      .wr_data(r_data_q),
      .rd_en  (deliver),
      .rd_addr(buf_rd_addr),
      .rd_data(buf_rd_data)
  );

  // delivery in address order per channel
  always_comb begin
    for (int channel = 0; channel < DmaRdChannels; channel++) begin
      logic inflight;
      logic [DmaPageBeatIdxW-1:0] beat;
      inflight = pipe_valid_q && (pipe_channel_q == DmaRdChanW'(channel));
      beat = read_q[channel][DmaPageBeatIdxW-1:0];
      deliver_request[channel] = head_valid_q[channel] && (avail_q[channel] != '0) &&
          (OutCountW'(out_count[channel]) + OutCountW'(inflight) < OutCountW'(OutDepth));
      head_page[channel] = read_q[channel][DmaPageBeatIdxW] ? head_meta_q[channel].second :
          head_first_q[channel];
      head_final[channel] = (read_q[channel] + 1'b1) == head_meta_q[channel].beats;
      head_err[channel] = err_q[head_page[channel]][beat];
      r_hit[channel] = r_fire && head_valid_q[channel] && (r_first == head_first_q[channel]);
      r_hit_load[channel] = r_fire && (r_first == order_page[channel]);
    end
  end

  gal_dma_arb #(
      .Count(DmaRdChannels)
  ) u_deliver_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (deliver_request),
      .advance    (deliver),
      .grant_valid(deliver_valid),
      .grant_index(deliver_channel)
  );

  assign deliver = deliver_valid;
  assign deliver_page = head_page[deliver_channel];
  assign deliver_done = head_final[deliver_channel];
  assign deliver_first = head_first_q[deliver_channel];

  // both pages of a burst stay reserved until its last beat leaves, as the first one is its id
  assign release_one = deliver && deliver_done;
  assign release_two = release_one &&
      (head_meta_q[deliver_channel].beats > DmaBurstW'(DmaPageBeats));
  assign buf_rd_addr = {deliver_page, read_q[deliver_channel][DmaPageBeatIdxW-1:0]};

  // the next burst of a channel moves up as the head finishes
  always_comb begin
    for (int channel = 0; channel < DmaRdChannels; channel++) begin
      deliver_here[channel] = deliver && (deliver_channel == DmaRdChanW'(channel));
      head_load[channel] = order_valid[channel] &&
          (!head_valid_q[channel] || (deliver_here[channel] && head_final[channel]));
    end
  end

  assign order_pop = head_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= '0;
      read_q <= '0;
      avail_q <= '0;
    end else begin
      for (int channel = 0; channel < DmaRdChannels; channel++) begin
        if (head_load[channel]) begin
          head_valid_q[channel] <= 1'b1;
          read_q[channel] <= '0;
          avail_q[channel] <= written_q[order_page[channel]] + DmaBurstW'(r_hit_load[channel]);
        end else begin
          if (deliver_here[channel] && head_final[channel]) begin
            head_valid_q[channel] <= 1'b0;
          end
          if (deliver_here[channel]) begin
            read_q[channel] <= read_q[channel] + 1'b1;
          end
          if (deliver_here[channel] != r_hit[channel]) begin
            avail_q[channel] <= r_hit[channel] ? avail_q[channel] + 1'b1 : avail_q[channel] - 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int channel = 0; channel < DmaRdChannels; channel++) begin
      if (head_load[channel]) begin
        head_first_q[channel] <= order_page[channel];
        head_meta_q[channel]  <= meta_q[order_page[channel]];
      end
    end
  end

  // page and tag bookkeeping
  always_comb begin
    for (int channel = 0; channel < DmaRdChannels; channel++) begin
      channel_taken[channel] = issue && issue_channel == DmaRdChanW'(channel);
      channel_given[channel] = release_one && deliver_channel == DmaRdChanW'(channel);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
      held_q <= '0;
      free_q <= DmaPageCountW'(DmaPages);
      tags_q <= DmaTagCountW'(AxiReadsMax);
    end else begin
      for (int page = 0; page < DmaPages; page++) begin
        if (issue && (page_low == DmaPageIdxW'(page) ||
                      (issue_two && page_high == DmaPageIdxW'(page)))) begin
          busy_q[page] <= 1'b1;
        end else if (release_one && (deliver_first == DmaPageIdxW'(page) ||
                                     (release_two && deliver_page == DmaPageIdxW'(page)))) begin
          busy_q[page] <= 1'b0;
        end
      end
      for (int channel = 0; channel < DmaRdChannels; channel++) begin
        if (channel_taken[channel] || channel_given[channel]) begin
          held_q[channel] <= held_q[channel] +
              (channel_taken[channel] ? DmaPageCountW'(issue_two) + 1'b1 : '0) -
              (channel_given[channel] ? DmaPageCountW'(release_two) + 1'b1 : '0);
        end
      end
      if (issue || release_one) begin
        free_q <= free_q - (issue ? DmaPageCountW'(issue_two) + 1'b1 : '0) +
            (release_one ? DmaPageCountW'(release_two) + 1'b1 : '0);
      end
      if (issue != r_done) begin
        tags_q <= issue ? tags_q - 1'b1 : tags_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else begin
      for (int page = 0; page < DmaPages; page++) begin
        if (issue && page_low == DmaPageIdxW'(page)) begin
          written_q[page] <= '0;
        end else if (r_fire && r_first == DmaPageIdxW'(page)) begin
          written_q[page] <= written_q[page] + 1'b1;
        end
      end
    end
  end

  // a part take is never the end of a request, so its beats are full
  always_ff @(posedge clk) begin
    if (issue) begin
      meta_q[page_low].beats <= issue_beats;
      meta_q[page_low].tail_lanes <= issue_part ? GatherLaneIdxW'(GatherLanes) :
          issue_burst.tail_lanes;
      meta_q[page_low].req_last <= issue_burst.req_last && !issue_part;
      meta_q[page_low].second <= page_high;
    end
    if (r_fire) begin
      err_q[r_page][r_count[DmaPageBeatIdxW-1:0]] <= r_err_q;
    end
  end

  // buffer read pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= 1'b0;
    end else begin
      pipe_valid_q <= deliver;
    end
  end

  always_ff @(posedge clk) begin
    if (deliver) begin
      pipe_channel_q <= deliver_channel;
      pipe_err_q <= head_err[deliver_channel];
      pipe_last_q <= deliver_done && head_meta_q[deliver_channel].req_last;
      pipe_lanes_q <= deliver_done ? head_meta_q[deliver_channel].tail_lanes :
          GatherLaneIdxW'(GatherLanes);
    end
  end

  assign pipe_beat.data  = buf_rd_data;
  assign pipe_beat.lanes = pipe_lanes_q;
  assign pipe_beat.last  = pipe_last_q;
  assign pipe_beat.err   = pipe_err_q;

  for (genvar channel = 0; channel < DmaRdChannels; channel++) begin : g_out
    assign out_push[channel] = pipe_valid_q && (pipe_channel_q == DmaRdChanW'(channel));

    gal_fifo #(
        .Width($bits(gal_dma_buf_beat_t)),
        .Depth(OutDepth)
    ) u_out (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(out_push[channel]),
        .push_ready(unused_out_push_ready[channel]),
        .push_data (pipe_beat),
        .pop_valid (out_valid[channel]),
        .pop_ready (out_ready[channel]),
        .pop_data  (out_beat[channel]),
        .count     (out_count[channel])
    );
  end

endmodule
