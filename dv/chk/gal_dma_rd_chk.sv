module gal_dma_rd_chk
  import gal_pkg::*;
#(
    localparam int unsigned OrderCountW = $clog2(DmaPages + 1),
    localparam int unsigned MetaW = DmaBurstW + GatherLaneIdxW + 1 + DmaPageIdxW
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic [     DmaPages-1:0]                    busy,
    input logic [     DmaPages-1:0][    DmaBurstW-1:0] written,
    input logic [     DmaPages-1:0][        MetaW-1:0] meta,
    input logic [DmaPageCountW-1:0]                    free,
    input logic [ DmaTagCountW-1:0]                    tags,
    input logic [DmaRdChannels-1:0][DmaPageCountW-1:0] held,
    input logic [DmaRdChannels-1:0][  OrderCountW-1:0] order_count,
    input logic [DmaRdChannels-1:0]                    head_valid,
    input logic [DmaRdChannels-1:0][  DmaPageIdxW-1:0] head_first,
    input logic [DmaRdChannels-1:0][    DmaBurstW-1:0] head_read,
    input logic [DmaRdChannels-1:0][    DmaBurstW-1:0] head_avail,
    input logic                                        issue,
    input logic                                        issue_two,
    input logic                                        release_one,
    input logic                                        release_two,
    input logic [  DmaPageIdxW-1:0]                    release_first,
    input logic                                        issue_part,
    input logic [    DmaBurstW-1:0]                    issue_request_beats,
    input logic [    DmaBurstW-1:0]                    issue_beats,
    input logic [  DmaPageIdxW-1:0]                    page_low,
    input logic [  DmaPageIdxW-1:0]                    page_high,
    input logic                                        r_fire,
    input logic [  DmaPageIdxW-1:0]                    r_first,
    input logic                                        r_done,
    input logic                                        deliver,
    input logic [  DmaPageIdxW-1:0]                    deliver_page,
    input logic [DmaRdChannels-1:0]                    out_push,
    input logic [DmaRdChannels-1:0]                    out_push_ready,
    input logic [       AxiIdW-1:0]                    m_axi_arid,
    input logic [      AxiLenW-1:0]                    m_axi_arlen,
    input logic                                        m_axi_arvalid,
    input logic                                        m_axi_arready,
    input logic [       AxiIdW-1:0]                    m_axi_rid,
    input logic                                        m_axi_rvalid,
    input logic                                        m_axi_rready
);

  logic [DmaPages-1:0][DmaBurstW-1:0] burst_beats;
  int unsigned held_total;
  int unsigned busy_total;
  int unsigned idle_total;
  int unsigned bursts_open_q;

  always_comb begin
    held_total = 0;
    busy_total = 0;
    idle_total = 0;
    for (int channel = 0; channel < DmaRdChannels; channel++) begin
      held_total += int'(held[channel]);
      idle_total += int'(held[channel] == '0);
    end
    for (int page = 0; page < DmaPages; page++) begin
      busy_total += int'(busy[page]);
      burst_beats[page] = meta[page][MetaW-1-:DmaBurstW];
    end
  end

  // bursts issued and not yet complete on the bus, counted here on their own
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts_open_q <= 0;
    end else begin
      bursts_open_q <= bursts_open_q + int'(issue) - int'(r_done);
    end
  end

  // page ownership
  pages_accounted :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_total == busy_total && busy_total + int'(free) == DmaPages)
  else $error("%m: %0d pages held, %0d busy, %0d free", held_total, busy_total, free);

  // the reservation rule, so that a stalled client cannot block the others
  reserve_kept :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free) >= idle_total)
  else $error("%m: %0d free pages for %0d channels holding none", free, idle_total);

  tags_accounted :
  assert property (@(posedge clk) disable iff (!rst_n) int'(tags) + bursts_open_q == AxiReadsMax)
  else $error("%m: %0d free tags with %0d bursts open", tags, bursts_open_q);

  issue_with_tag :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> tags != '0)
  else $error("%m: read issued with no tag free");

  issue_free_pages :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !busy[page_low] &&
      (!issue_two || (!busy[page_high] && page_high != page_low)))
  else $error("%m: read issued into a busy page");

  issue_fits :
  assert property (@(posedge clk) disable iff (!rst_n) issue |->
      issue_beats != '0 && issue_beats <= DmaBurstW'(issue_two ? 2 * DmaPageBeats : DmaPageBeats) &&
      (!issue_part || issue_request_beats > DmaBurstW'(DmaPageBeats)) &&
      (!issue_two || issue_beats > DmaBurstW'(DmaPageBeats)))
  else $error("%m: burst of %0d beats issued into its pages", issue_beats);

  for (genvar channel = 0; channel < DmaRdChannels; channel++) begin : g_channel
    order_within_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(order_count[channel]) + int'(head_valid[channel]) <= int'(held[channel]))
    else $error("%m: channel %0d has more bursts than pages", channel);

    avail_matches_burst :
    assert property (@(posedge clk) disable iff (!rst_n) head_valid[channel] |->
        int'(head_avail[channel]) + int'(head_read[channel]) == int'(written[head_first[channel]]))
    else
      $error(
          "%m: channel %0d counts %0d deliverable beats, burst has %0d",
          channel,
          head_avail[channel],
          int'(written[head_first[channel]]) - int'(head_read[channel])
      );

    out_never_full :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_push[channel] |-> out_push_ready[channel])
    else $error("%m: output queue of channel %0d overflowed", channel);
  end

  r_into_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_fire |-> busy[r_first] && written[r_first] < burst_beats[r_first])
  else $error("%m: read data for burst %0d beyond its reservation", r_first);

  deliver_from_busy :
  assert property (@(posedge clk) disable iff (!rst_n) deliver |-> busy[deliver_page])
  else $error("%m: delivery from a free page");

  r_never_stalled :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> m_axi_rready)
  else $error("%m: read data stalled");

  // reads on the bus, counted from the address and data handshakes alone
  int unsigned bus_owed_q[DmaPages];
  int unsigned bus_open_q;
  logic r_final;

  assign r_final = m_axi_rvalid && m_axi_rready && (bus_owed_q[m_axi_rid] == 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int page = 0; page < DmaPages; page++) bus_owed_q[page] <= 0;
      bus_open_q <= 0;
    end else begin
      for (int page = 0; page < DmaPages; page++) begin
        if (m_axi_arvalid && m_axi_arready && (m_axi_arid == AxiIdW'(page))) begin
          bus_owed_q[page] <= int'(m_axi_arlen) + 1;
        end else if (m_axi_rvalid && m_axi_rready && (m_axi_rid == AxiIdW'(page)) &&
                     (bus_owed_q[page] != 0)) begin
          bus_owed_q[page] <= bus_owed_q[page] - 1;
        end
      end
      bus_open_q <= bus_open_q + int'(m_axi_arvalid && m_axi_arready) - int'(r_final);
    end
  end

  // shadow of the page claims, by the first page of each read
  logic [DmaPages-1:0] owned_q;
  logic [DmaPages-1:0] first_q;
  logic [DmaPages-1:0] two_q;
  logic [DmaPages-1:0] sent_q;
  logic [DmaPages-1:0][DmaPageIdxW-1:0] second_q;
  logic [DmaPages-1:0][DmaBurstW-1:0] claimed_beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
      first_q <= '0;
      two_q   <= '0;
      sent_q  <= '0;
    end else begin
      if (release_one) begin
        owned_q[release_first] <= 1'b0;
        first_q[release_first] <= 1'b0;
        sent_q[release_first]  <= 1'b0;
        if (release_two) owned_q[second_q[release_first]] <= 1'b0;
      end
      if (m_axi_arvalid && m_axi_arready) sent_q[m_axi_arid] <= 1'b1;
      if (issue) begin
        owned_q[page_low]         <= 1'b1;
        first_q[page_low]         <= 1'b1;
        two_q[page_low]           <= issue_two;
        second_q[page_low]        <= page_high;
        claimed_beats_q[page_low] <= issue_beats;
        if (issue_two) owned_q[page_high] <= 1'b1;
      end
    end
  end

  bus_reads_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      bus_open_q + int'(m_axi_arvalid) <= AxiReadsMax)
  else $error("%m: %0d reads open on the bus with arvalid %0b", bus_open_q, m_axi_arvalid);

  issue_unclaimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> !owned_q[page_low] && (!issue_two || !owned_q[page_high]))
  else $error("%m: read issued into a page another read holds");

  ar_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      owned_q[m_axi_arid] && first_q[m_axi_arid] && !sent_q[m_axi_arid] &&
      (int'(m_axi_arlen) + 1 == int'(claimed_beats_q[m_axi_arid])))
  else $error("%m: address of read %0d sent without its own claim", m_axi_arid);

  release_own :
  assert property (@(posedge clk) disable iff (!rst_n) release_one |->
      owned_q[release_first] && first_q[release_first] && sent_q[release_first] &&
      (bus_owed_q[release_first] == 0) && (release_two == two_q[release_first]) &&
      (!release_two || (deliver_page == second_q[release_first])))
  else $error("%m: pages of read %0d released before its data or not as claimed", release_first);

  claims_match :
  assert property (@(posedge clk) disable iff (!rst_n) busy == owned_q)
  else $error("%m: busy pages %h, claimed pages %h", busy, owned_q);

endmodule

// attached to every gal_dma_rd that is compiled with this file
bind gal_dma_rd gal_dma_rd_chk u_rd_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .busy               (busy_q),
    .written            (written_q),
    .meta               (meta_q),
    .free               (free_q),
    .tags               (tags_q),
    .held               (held_q),
    .order_count        (unused_order_count),
    .head_valid         (head_valid_q),
    .head_first         (head_first_q),
    .head_read          (read_q),
    .head_avail         (avail_q),
    .issue              (issue),
    .issue_two          (issue_two),
    .release_one        (release_one),
    .release_two        (release_two),
    .release_first      (deliver_first),
    .issue_part         (issue_part),
    .issue_request_beats(issue_burst.beats),
    .issue_beats        (issue_beats),
    .page_low           (page_low),
    .page_high          (page_high),
    .r_fire             (r_fire),
    .r_first            (r_first),
    .r_done             (r_done),
    .deliver            (deliver),
    .deliver_page       (deliver_page),
    .out_push           (out_push),
    .out_push_ready     (unused_out_push_ready),
    .m_axi_arid         (m_axi_arid),
    .m_axi_arlen        (m_axi_arlen),
    .m_axi_arvalid      (m_axi_arvalid),
    .m_axi_arready      (m_axi_arready),
    .m_axi_rid          (m_axi_rid),
    .m_axi_rvalid       (m_axi_rvalid),
    .m_axi_rready       (m_axi_rready)
);
