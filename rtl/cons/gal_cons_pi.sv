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

  localparam int unsigned Lanes = 4;
  localparam int unsigned Rows = (DciKMax + Lanes - 1) / Lanes;
  localparam int unsigned RowW = 6;
  localparam int unsigned ShiftW = $clog2(Lanes + 1);
  localparam int unsigned EntryW = $clog2(CrcKMax);

  logic [PairIdxW-1:0] buffer_q;
  logic [DciKW-1:0] drop_q;
  logic issue_q;
  logic [RowW-1:0] row_q;
  logic valid_s1;
  logic [Lanes-1:0][DciKW-1:0] pattern_s1;
  logic valid_s2;
  logic [Lanes-1:0] keep_s2;
  logic [Lanes-1:0][EntryW-1:0] value_s2;
  logic [Lanes-1:0][EntryW-1:0] kept_s3;
  logic [Lanes:1] shift_s3;
  logic [PairCount-1:0] insert_s3;
  logic [PairCount-1:0] clear_q;
  logic [PairCount-1:0][CrcKMax-1:0][EntryW-1:0] table_q;

  logic [Lanes-1:0][DciKW-1:0] rom_pattern;
  logic [Lanes-1:0][EntryW-1:0] kept;
  logic [ShiftW-1:0] kept_count;

  gal_cons_pi_rom u_rom (
      .pi_row    (row_q),
      .pi_pattern(rom_pattern)
  );

  assign busy = issue_q || valid_s1 || valid_s2 || (insert_s3 != '0);

  // rows from the end of the pattern, so that Pi(0) arrives last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
      row_q <= '0;
      buffer_q <= '0;
      drop_q <= '0;
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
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
    end
  end

  always_ff @(posedge clk) begin
    if (issue_q) begin
      pattern_s1 <= rom_pattern;
    end
    if (valid_s1) begin
      for (int l = 0; l < Lanes; l++) begin
        keep_s2[l]  <= pattern_s1[l] >= drop_q;
        value_s2[l] <= EntryW'(pattern_s1[l] - drop_q);
      end
    end
  end

  // entries kept for this K, in pattern order
  always_comb begin
    kept = '0;
    kept_count = '0;
    for (int l = 0; l < Lanes; l++) begin
      if (keep_s2[l]) begin
        kept[kept_count[1:0]] = value_s2[l];
        kept_count = kept_count + ShiftW'(1);
      end
    end
  end

  // selects of the table update come straight from flops because they fan out to every entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q   <= '0;
      insert_s3 <= '0;
      shift_s3  <= '0;
    end else begin
      for (int b = 0; b < PairCount; b++) begin
        clear_q[b]   <= start_valid && start_buffer == PairIdxW'(b);
        insert_s3[b] <= valid_s2 && buffer_q == PairIdxW'(b) && kept_count != '0;
      end
      for (int sh = 1; sh <= Lanes; sh++) begin
        shift_s3[sh] <= int'(kept_count) == sh;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      kept_s3 <= kept;
    end
  end

  // shift the table up and insert at entry 0
  always_ff @(posedge clk) begin
    for (int b = 0; b < PairCount; b++) begin
      if (clear_q[b]) begin
        table_q[b] <= '0;
      end else if (insert_s3[b]) begin
        for (int i = 0; i < CrcKMax; i++) begin
          for (int sh = 1; sh <= Lanes; sh++) begin
            if (shift_s3[sh]) begin
              table_q[b][i] <= (i < sh) ? kept_s3[i%Lanes] : table_q[b][(i+CrcKMax-sh)%CrcKMax];
            end
          end
        end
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
