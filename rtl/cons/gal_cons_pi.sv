module gal_cons_pi
  import gal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                start_valid,
    input  logic [PairIdxW-1:0] start_buffer,
    input  logic [   DciKW-1:0] start_k,
    output logic                busy,

    output logic [PairCount-1:0][DciKMax-1:0][DciKW-1:0] cons_crc_pi
);

  localparam int unsigned Lanes = 16;
  localparam int unsigned GroupLanes = 4;
  localparam int unsigned Groups = Lanes / GroupLanes;
  localparam int unsigned Rows = (DciKMax + Lanes - 1) / Lanes;
  localparam int unsigned RowW = $clog2(Rows);
  localparam int unsigned PackW = $clog2(Lanes);
  localparam int unsigned LocalW = $clog2(GroupLanes);
  localparam int unsigned GroupCountW = $clog2(GroupLanes + 1);
  localparam int unsigned CountW = $clog2(Lanes + 1);
  localparam int unsigned EntryW = $clog2(CrcKMax);

  logic [PairIdxW-1:0] buffer_q;
  logic [DciKW-1:0] drop_q;
  logic issue_q;
  logic [RowW-1:0] row_q;
  logic valid_s1;
  logic last_s1;
  logic [Lanes-1:0][DciKW-1:0] pattern_s1;
  logic valid_s2;
  logic last_s2;
  logic [Lanes-1:0] keep_s2;
  logic [Lanes-1:0][EntryW-1:0] value_s2;
  logic [Lanes-1:0][LocalW-1:0] ahead_s2;
  logic [Groups-1:0][GroupCountW-1:0] group_count_s2;
  logic valid_s3;
  logic last_s3;
  logic [Lanes-1:0][EntryW-1:0] kept_s3;
  logic [Lanes:0] shift_s3;
  logic [CrcKMax-1:0][EntryW-1:0] work_q;
  logic [PairCount-1:0] copy_q;
  logic [PairCount-1:0][CrcKMax-1:0][EntryW-1:0] table_q;

  logic [Lanes-1:0][DciKW-1:0] rom_pattern;
  logic [Lanes-1:0] keep;
  logic [Lanes-1:0][LocalW-1:0] ahead;
  logic [Groups-1:0][GroupCountW-1:0] group_count;
  logic [Lanes-1:0][PackW-1:0] slot;
  logic [Lanes-1:0][EntryW-1:0] kept;
  logic [CountW-1:0] kept_count;

  gal_cons_pi_rom u_rom (
      .pi_row    (row_q),
      .pi_pattern(rom_pattern)
  );

  assign busy = issue_q || valid_s1 || valid_s2 || valid_s3 || (copy_q != '0);

  // rows from the end of the pattern, so that Pi(0) arrives last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
      row_q <= '0;
      buffer_q <= '0;
      drop_q <= '0;
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      last_s1 <= 1'b0;
      last_s2 <= 1'b0;
      last_s3 <= 1'b0;
      copy_q <= '0;
    end else begin
      if (start_valid) begin
        issue_q <= 1'b1;
        row_q <= RowW'(Rows - 1);
        buffer_q <= start_buffer;
        drop_q <= DciKW'(DciKMax) - start_k;
      end else if (issue_q) begin
        row_q <= row_q - RowW'(1);
        if (row_q == '0) begin
          issue_q <= 1'b0;
        end
      end
      valid_s1 <= issue_q;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      last_s1  <= issue_q && row_q == '0;
      last_s2  <= last_s1;
      last_s3  <= last_s2;
      for (int b = 0; b < PairCount; b++) begin
        copy_q[b] <= valid_s3 && last_s3 && buffer_q == PairIdxW'(b);
      end
    end
  end

  // entries kept for this K and their count ahead of each lane of a group of four
  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      logic [GroupCountW-1:0] running;
      running = '0;
      for (int l = 0; l < GroupLanes; l++) begin
        keep[g*GroupLanes+l] = pattern_s1[g*GroupLanes+l] >= drop_q
            && pattern_s1[g*GroupLanes+l] < DciKW'(DciKMax);
        ahead[g*GroupLanes+l] = LocalW'(running);
        running = running + GroupCountW'(keep[g*GroupLanes+l]);
      end
      group_count[g] = running;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_q) begin
      pattern_s1 <= rom_pattern;
    end
    if (valid_s1) begin
      keep_s2 <= keep;
      ahead_s2 <= ahead;
      group_count_s2 <= group_count;
      for (int l = 0; l < Lanes; l++) begin
        value_s2[l] <= EntryW'(pattern_s1[l] - drop_q);
      end
    end
  end

  // kept entries packed to the low slots, in pattern order
  always_comb begin
    logic [CountW-1:0] sums[Groups];
    for (int g = 0; g < Groups; g++) begin
      sums[g] = CountW'(group_count_s2[g]);
    end
    for (int span = 1; span < Groups; span = span << 1) begin
      for (int g = Groups - 1; g >= span; g--) begin
        sums[g] = sums[g] + sums[g-span];
      end
    end
    for (int g = 0; g < Groups; g++) begin
      for (int l = 0; l < GroupLanes; l++) begin
        slot[g*GroupLanes+l] = ((g == 0) ? '0 : PackW'(sums[(g+Groups-1)%Groups]))
            + PackW'(ahead_s2[g*GroupLanes+l]);
      end
    end
    kept_count = sums[Groups-1];
    kept = '0;
    for (int s = 0; s < Lanes; s++) begin
      for (int l = s; l < Lanes; l++) begin
        kept[s] = kept[s] | (value_s2[l] & {EntryW{keep_s2[l] && slot[l] == PackW'(s)}});
      end
    end
  end

  // the shift select comes straight from flops because it fans out to every entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_s3 <= '0;
    end else begin
      for (int sh = 0; sh <= Lanes; sh++) begin
        shift_s3[sh] <= valid_s2 && int'(kept_count) == sh;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      kept_s3 <= kept;
    end
  end

  // working table, shifted up with the row's entries inserted at entry 0
  always_ff @(posedge clk) begin
    if (start_valid) begin
      work_q <= '0;
    end else if (valid_s3) begin
      for (int i = 0; i < CrcKMax; i++) begin
        for (int sh = 1; sh <= Lanes; sh++) begin
          if (shift_s3[sh]) begin
            work_q[i] <= (i < sh) ? kept_s3[i%Lanes] : work_q[(i+CrcKMax-sh)%CrcKMax];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < PairCount; b++) begin
      if (copy_q[b]) begin
        table_q[b] <= work_q;
      end
    end
  end

  // entries are below K and take the bits of the build's largest K. the entries past that K stay
  // zero, as a build holds no larger K
  always_comb begin
    cons_crc_pi = '0;
    for (int b = 0; b < PairCount; b++) begin
      for (int i = 0; i < CrcKMax; i++) begin
        cons_crc_pi[b][i] = DciKW'(table_q[b][i]);
      end
    end
  end

endmodule
