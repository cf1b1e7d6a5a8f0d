module gal_tb_axi_mem
  import gal_pkg::*;
  import gal_tb_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic [  AxiIdW-1:0] awid,
    input  logic [AxiAddrW-1:0] awaddr,
    input  logic [ AxiLenW-1:0] awlen,
    input  logic [         2:0] awsize,
    input  logic [         1:0] awburst,
    input  logic                awvalid,
    output logic                awready,
    input  logic [AxiDataW-1:0] wdata,
    input  logic [AxiStrbW-1:0] wstrb,
    input  logic                wlast,
    input  logic                wvalid,
    output logic                wready,
    output logic [  AxiIdW-1:0] bid,
    output logic [         1:0] bresp,
    output logic                bvalid,
    input  logic                bready,
    input  logic [  AxiIdW-1:0] arid,
    input  logic [AxiAddrW-1:0] araddr,
    input  logic [ AxiLenW-1:0] arlen,
    input  logic [         2:0] arsize,
    input  logic [         1:0] arburst,
    input  logic                arvalid,
    output logic                arready,
    output logic [  AxiIdW-1:0] rid,
    output logic [AxiDataW-1:0] rdata,
    output logic [         1:0] rresp,
    output logic                rlast,
    output logic                rvalid,
    input  logic                rready
);

  typedef struct {
    longint unsigned seq;
    logic [AxiIdW-1:0] id;
    addr_t addr;
    int unsigned len;
    int unsigned beat;
    longint unsigned ready_cycle;
    logic [1:0] resp;
    int log_index;
  } burst_t;

  typedef struct {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic last;
    longint unsigned cycle;
  } wbeat_t;

  burst_t aw_queue[$];
  wbeat_t w_queue[$];
  burst_t b_queue[$];
  burst_t r_queue[$];
  longint unsigned seq_next;
  longint unsigned b_seq;
  longint unsigned r_seq;
  longint unsigned r_last_seq;
  bit r_mid_burst;

  function automatic int find_seq(ref burst_t queue[$], input longint unsigned seq);
    foreach (queue[i]) begin
      if (queue[i].seq == seq) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic bit oldest_of_id(ref burst_t queue[$], input int index);
    for (int i = 0; i < index; i++) begin
      if (queue[i].id == queue[index].id) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic [1:0] count_error(ref int after);
    if (after < 0) begin
      return AXI_RESP_OKAY;
    end
    if (after == 0) begin
      after = -1;
      return err_count_resp;
    end
    after--;
    return AXI_RESP_OKAY;
  endfunction

  function automatic logic [1:0] worst(logic [1:0] a, logic [1:0] b);
    if (a == AXI_RESP_OKAY) begin
      return b;
    end
    return a;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      r_queue.delete();
      r_mid_burst = 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      bvalid  <= 1'b0;
      bid     <= '0;
      bresp   <= '0;
      rvalid  <= 1'b0;
      rid     <= '0;
      rdata   <= '0;
      rresp   <= '0;
      rlast   <= 1'b0;
    end else begin
      automatic bit b_hold = 1'b0;
      automatic bit r_hold = 1'b0;

      // address and data acceptance
      if (awvalid && awready) begin
        automatic burst_t burst;
        automatic write_rec_t rec;
        burst.seq = seq_next++;
        burst.id = awid;
        burst.addr = awaddr;
        burst.len = int'(awlen);
        burst.beat = 0;
        burst.resp = count_error(err_write_after);
        burst.resp = worst(burst.resp, err_lookup(
                           awaddr, awaddr + addr_t'((awlen + 1) * AxiBeatBytes) - 1, 1'b1));
        rec.lo = awaddr;
        rec.hi = awaddr + addr_t'((awlen + 1) * AxiBeatBytes) - 1;
        rec.aw_cycle = cycle;
        rec.first_w_cycle = 0;
        rec.last_w_cycle = 0;
        rec.b_cycle = 0;
        rec.resp = burst.resp;
        write_log.push_back(rec);
        burst.log_index = write_log.size() - 1;
        aw_queue.push_back(burst);
        write_bursts++;
      end

      if (wvalid && wready) begin
        automatic wbeat_t beat;
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        beat.cycle = cycle;
        w_queue.push_back(beat);
      end

      if (arvalid && arready) begin
        automatic burst_t burst;
        burst.seq = seq_next++;
        burst.id = arid;
        burst.addr = araddr;
        burst.len = int'(arlen);
        burst.beat = 0;
        burst.ready_cycle = cycle + longint'(urange(
            bus_cfg.read_latency_min, bus_cfg.read_latency_max));
        burst.resp = count_error(err_read_after);
        read_log.push_back('{araddr, araddr + addr_t'((arlen + 1) * AxiBeatBytes) - 1, cycle, 0});
        burst.log_index = read_log.size() - 1;
        r_queue.push_back(burst);
        read_bursts++;
      end

      // responses taken
      if (bvalid && bready) begin
        automatic int index = find_seq(b_queue, b_seq);
        if (index >= 0) begin
          if (b_queue[index].log_index < write_log.size()) begin
            write_log[b_queue[index].log_index].b_cycle = cycle;
          end
          b_queue.delete(index);
        end
      end else if (bvalid) begin
        b_hold = 1'b1;
      end

      if (rvalid && rready) begin
        automatic int index = find_seq(r_queue, r_seq);
        if (index >= 0) begin
          if (r_queue[index].beat == r_queue[index].len) begin
            read_log[r_queue[index].log_index].last_cycle = cycle;
            r_queue.delete(index);
            r_mid_burst = 1'b0;
          end else begin
            r_queue[index].beat++;
            r_mid_burst = 1'b1;
          end
        end
        r_last_seq = r_seq;
      end else if (rvalid) begin
        r_hold = 1'b1;
      end

      // write data into memory
      while (aw_queue.size() != 0 && w_queue.size() != 0) begin
        automatic wbeat_t beat = w_queue.pop_front();
        automatic addr_t base = aw_queue[0].addr + addr_t'(aw_queue[0].beat * AxiBeatBytes);
        if (aw_queue[0].beat == 0) begin
          write_log[aw_queue[0].log_index].first_w_cycle = beat.cycle;
        end
        for (int i = 0; i < AxiStrbW; i++) begin
          if (beat.strb[i] && aw_queue[0].resp == AXI_RESP_OKAY) begin
            mem_write8(base + addr_t'(i), beat.data[8*i+:8]);
          end
        end
        if (beat.last != (aw_queue[0].beat == aw_queue[0].len)) begin
          fail($sformatf("axi wlast %0d on beat %0d of a %0d-beat burst at 0x%0h", beat.last,
                         aw_queue[0].beat, aw_queue[0].len + 1, aw_queue[0].addr));
        end
        if (aw_queue[0].beat == aw_queue[0].len) begin
          automatic burst_t burst = aw_queue.pop_front();
          write_log[burst.log_index].last_w_cycle = beat.cycle;
          burst.ready_cycle = cycle + longint'(urange(
              bus_cfg.write_latency_min, bus_cfg.write_latency_max));
          b_queue.push_back(burst);
        end else begin
          aw_queue[0].beat++;
        end
      end

      // channel readies
      awready <= chance(bus_cfg.aw_ready_pct);
      wready  <= chance(bus_cfg.w_ready_pct);
      arready <= chance(bus_cfg.ar_ready_pct);

      // write response
      if (!b_hold) begin
        automatic int eligible[$];
        bvalid <= 1'b0;
        foreach (b_queue[i]) begin
          if (b_queue[i].ready_cycle <= cycle && oldest_of_id(b_queue, i)) begin
            eligible.push_back(i);
            if (!bus_cfg.reorder) begin
              break;
            end
          end
        end
        if (!bus_cfg.reorder && eligible.size() != 0 && eligible[0] != 0) begin
          eligible.delete();
        end
        if (eligible.size() != 0 && chance(bus_cfg.b_valid_pct)) begin
          automatic int pick = eligible[$urandom%eligible.size()];
          bvalid <= 1'b1;
          bid    <= b_queue[pick].id;
          bresp  <= b_queue[pick].resp;
          b_seq = b_queue[pick].seq;
        end
      end

      // read data
      if (!r_hold) begin
        automatic int eligible[$];
        automatic int pick = -1;
        automatic int first_free = -1;
        rvalid <= 1'b0;
        if (r_mid_burst && !bus_cfg.interleave) begin
          pick = find_seq(r_queue, r_last_seq);
        end else begin
          foreach (r_queue[i]) begin
            if (read_held(r_queue[i].addr, r_queue[i].addr + addr_t'(
                          (r_queue[i].len + 1) * AxiBeatBytes) - 1)) begin
              continue;
            end
            if (first_free < 0) first_free = i;
            if (r_queue[i].ready_cycle <= cycle && oldest_of_id(r_queue, i)) begin
              eligible.push_back(i);
              if (!bus_cfg.reorder) begin
                break;
              end
            end
          end
          if (!bus_cfg.reorder && eligible.size() != 0 && eligible[0] != first_free) begin
            eligible.delete();
          end
          if (eligible.size() != 0) begin
            pick = eligible[$urandom%eligible.size()];
          end
        end
        if (pick >= 0 && chance(bus_cfg.r_valid_pct)) begin
          automatic burst_t burst = r_queue[pick];
          automatic addr_t base = burst.addr + addr_t'(burst.beat * AxiBeatBytes);
          automatic logic [AxiDataW-1:0] data;
          for (int i = 0; i < AxiBeatBytes; i++) begin
            data[8*i+:8] = mem_read8(base + addr_t'(i));
          end
          if (r_mid_burst && burst.seq != r_last_seq) begin
            reads_interleaved++;
          end
          if (burst.beat == 0 && pick != 0) begin
            reads_reordered++;
          end
          rvalid <= 1'b1;
          rid    <= burst.id;
          rdata  <= data;
          rresp  <= worst(burst.resp, err_lookup(base, base + addr_t'(AxiBeatBytes - 1), 1'b0));
          rlast  <= (burst.beat == burst.len);
          r_seq = burst.seq;
        end
      end
    end
  end

endmodule
