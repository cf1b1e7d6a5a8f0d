module gal_model_dpi_tb;
  `include "gal_model_dpi.svh"

  byte llr[8192];
  byte uci_llr[16385];
  int records[1536];
  byte unsigned frozen[512];
  byte unsigned uci_frozen[1024];
  byte unsigned uci_parity[1024];
  int errors = 0;

  task automatic expect_true(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $display("FAIL: %s", what);
    end
  endtask

  initial begin
    string case_file;
    int fd;
    int a;
    int e;
    int list_size;
    int rnti_count;
    int rnti[4];
    int class_mask;
    int expect_index;
    int expect_steps;
    int expect_nodes;
    string payload_text;
    int value;
    int status;
    int rnti_index;
    int abs_metric;
    bit [159:0] payload;
    int list_steps;
    int nodes;
    int n_log2;
    int mode;
    int count;
    int next_position;
    int frozen_count;
    int decided;
    int early_end;
    string uci_file;
    int uci_a;
    int e_uci;
    bit [1705:0] uci_payload;
    int segment_pass;
    int metric0;
    int metric1;
    int segments;

    if (!$value$plusargs("case=%s", case_file)) $fatal(1, "no +case=<file>");
    fd = $fopen(case_file, "r");
    if (fd == 0) $fatal(1, "cannot open %s", case_file);
    void'($fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d",
        a,
        e,
        list_size,
        rnti_count,
        rnti[0],
        rnti[1],
        rnti[2],
        rnti[3],
        class_mask,
        expect_index,
        expect_steps,
        expect_nodes
    ));
    void'($fscanf(fd, "%s", payload_text));
    // bits 7:6 are random, so the model must sign-extend from bit 5
    for (int i = 0; i < e; i++) begin
      void'($fscanf(fd, "%d", value));
      expect_true(value >= 0 && value < 64, "case file llr range");
      llr[i] = byte'(value | (($urandom & 3) << 6));
    end
    $fclose(fd);

    // decode through the import
    status = gal_model_decode(
        a,
        e,
        list_size,
        rnti_count,
        rnti[0],
        rnti[1],
        rnti[2],
        rnti[3],
        class_mask,
        0,
        llr,
        rnti_index,
        abs_metric,
        payload,
        list_steps,
        nodes,
        decided,
        early_end
    );
    expect_true(status == 1, "no hit");
    expect_true(early_end == 0, "clean frame ended early");
    expect_true(rnti_index == expect_index, "rnti index");
    expect_true(abs_metric == 0, "metric of a clean frame");
    expect_true(list_steps == expect_steps && nodes == expect_nodes, "step and node counts");
    for (int i = 0; i < 160; i++)
    expect_true(payload[i] == (i < a && payload_text[i] == "1"), $sformatf("payload bit %0d", i));

    // code, frozen set and schedule agree with each other
    expect_true(gal_model_code_params(a, e, n_log2, mode) == 0 && mode <= 2, "code parameters");
    count = gal_model_frozen(a, e, frozen);
    expect_true(count == (1 << n_log2), "frozen set length");
    frozen_count = 0;
    for (int i = 0; i < count; i++) frozen_count += int'(frozen[i]);
    expect_true(frozen_count == count - a - 24, "frozen count");
    count = gal_model_schedule(a, e, class_mask, records, 512);
    expect_true(count > 0 && count <= 512, "schedule length");
    next_position = 0;
    for (int i = 0; i < count; i++) begin
      expect_true(records[3*i+1] << records[3*i] == next_position, "schedule order");
      next_position += 1 << records[3*i];
    end
    expect_true(next_position == (1 << n_log2), "schedule covers the tree");
    expect_true(decided == (1 << n_log2), "decided positions of a full decode");
    expect_true(gal_model_code_params(40, 63, n_log2, mode) == -1, "invalid job accepted");

    // uplink job: a e_uci list class_mask, payload bits, llr values
    if ($value$plusargs("uci_case=%s", uci_file)) begin
      fd = $fopen(uci_file, "r");
      if (fd == 0) $fatal(1, "cannot open %s", uci_file);
      void'($fscanf(fd, "%d %d %d %d", uci_a, e_uci, list_size, class_mask));
      void'($fscanf(fd, "%s", payload_text));
      for (int i = 0; i < e_uci; i++) begin
        void'($fscanf(fd, "%d", value));
        uci_llr[i] = byte'(value | (($urandom & 3) << 6));
      end
      $fclose(fd);
      status = gal_model_uci_decode(
          uci_a,
          e_uci,
          list_size,
          class_mask,
          uci_llr,
          uci_payload,
          segment_pass,
          metric0,
          metric1,
          list_steps,
          nodes
      );
      segments = gal_model_uci_code(uci_a, e_uci, n_log2, mode, uci_frozen, uci_parity);
      frozen_count = 0;
      for (int i = 0; i < (1 << n_log2); i++)
      frozen_count += int'(uci_frozen[i] == 0 && uci_parity[i] == 0);
      expect_true(frozen_count == (uci_a + 1) / 2 + 11, "uci data positions of a segment");
      expect_true(status == 1, "uci job failed");
      expect_true(segments == 2 && segment_pass == 3, "uci segments passed");
      expect_true(metric0 == 0 && metric1 == 0, "uci metrics of a clean frame");
      expect_true(list_steps > 0 && nodes > 0, "uci step and node counts");
      for (int i = 0; i < 1706; i++)
      expect_true(uci_payload[i] == (i < uci_a && payload_text[i] == "1"),
                  $sformatf("uci payload bit %0d", i));
      expect_true(gal_model_uci_decode(
          12, 20, 8, class_mask, uci_llr, uci_payload, segment_pass, metric0, metric1,
          list_steps, nodes
      ) == -1, "uci job a=12 e_uci=20 accepted");
    end else begin
      expect_true(0, "no +uci_case=<file>");
    end

    if (errors == 0)
      $display("gal_model_dpi_tb: pass (a=%0d e=%0d, %0d nodes; uplink a=%0d e_uci=%0d)", a, e,
               count, uci_a, e_uci);
    else $fatal(1, "gal_model_dpi_tb: %0d failures", errors);
    $finish;
  end
endmodule
