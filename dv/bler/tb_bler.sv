module tb_bler;

  import ht_pkg::*;
  import ht_ref_pkg::*;

  // one candidate a line: frame, A, level, RNTI count, four RNTIs in hex, then E characters
  // that carry the raw 6-bit LLRs as '0' + (llr + 32)
  localparam byte LLR_CHAR_BASE = 8'd48;
  localparam int LLR_OFFSET = 32;
  localparam int LINE_HEX_DIGITS = 8;

  string in_path;
  string out_path;
  string line_text;
  string trace_path;
  line_t line[2][LEVELS];
  int nodes;
  int in_fd;
  int out_fd;
  int frames;
  int failed;

  initial begin
    failed = 0;
    frames = 0;

    // package defaults, or ten hex words (list 2 at levels 1 to 16, then list 8)
    for (int size = 0; size < 2; size++) begin
      for (int level = 0; level < LEVELS; level++) line[size][level] = LINE_DEFAULTS[size][level];
    end
    if ($value$plusargs("LINES=%s", line_text)) begin
      if (line_text.len() != 2 * LEVELS * LINE_HEX_DIGITS) begin
        $display("TEST bler FAIL: +LINES= needs %0d hex words", 2 * LEVELS);
        failed = 1;
      end else begin
        for (int w = 0; w < 2 * LEVELS; w++) begin
          line[w/LEVELS][w%LEVELS] = line_text.substr(
              w * LINE_HEX_DIGITS, w * LINE_HEX_DIGITS + LINE_HEX_DIGITS - 1).atohex();
        end
      end
    end

    // +TRACE= writes the check points of every pass for the line study
    if ($value$plusargs("TRACE=%s", trace_path)) begin
      ref_trace_fd = $fopen(trace_path, "w");
      if (ref_trace_fd == 0) begin
        $display("TEST bler FAIL: cannot open %s", trace_path);
        failed = 1;
      end
    end

    // +NODES=0 decodes leaf by leaf, for the cross-check against the integer float decoder
    if (!$value$plusargs("NODES=%d", nodes)) nodes = 1;

    if (!$value$plusargs("IN=%s", in_path) || !$value$plusargs("OUT=%s", out_path)) begin
      $display("TEST bler FAIL: +IN= and +OUT= are needed");
      failed = 1;
    end else if (failed == 0) begin
      in_fd  = $fopen(in_path, "r");
      out_fd = $fopen(out_path, "w");
      if (in_fd == 0 || out_fd == 0) begin
        $display("TEST bler FAIL: cannot open %s or %s", in_path, out_path);
        failed = 1;
      end
    end

    while (failed == 0) begin
      int frame;
      int a;
      int level;
      int rnti_count;
      logic [15:0] rnti[4];
      string text;
      int got;
      code_t code;
      logic [2:0] level_idx;
      logic [5:0] e_llr[$];
      logic signed [7:0] d[NMAX];
      pass_result_t pass[2];
      int mu;

      got = $fscanf(
          in_fd,
          "%d %d %d %d %h %h %h %h %s\n",
          frame,
          a,
          level,
          rnti_count,
          rnti[0],
          rnti[1],
          rnti[2],
          rnti[3],
          text
      );
      if (got <= 0) break;
      if (got != 9 || rnti_count < 1 || rnti_count > RNTI_MAX) begin
        $display("TEST bler FAIL: bad line after frame %0d", frame);
        failed = 1;
        break;
      end

      code = ref_code(a, level);
      level_idx = level_index(LEVEL_W'(level));
      if (text.len() != int'(code.e) || int'(level_idx) >= LEVELS) begin
        $display("TEST bler FAIL: frame %0d holds %0d LLRs at level %0d, E = %0d", frame,
                 text.len(), level, code.e);
        failed = 1;
        break;
      end

      e_llr.delete();
      for (int k = 0; k < text.len(); k++) begin
        e_llr.push_back(LLR_IN_W'(int'(text.getc(k)) - int'(LLR_CHAR_BASE) - LLR_OFFSET));
      end
      ref_recover(code, e_llr, d);
      mu = ref_channel_mu(level, e_llr);

      // list 2 and list 8 on their own lines, the adaptive list is put together from the two
      for (int size = 0; size < 2; size++) begin
        pass[size] = ref_decode_pass(code, d, size == 1, rnti_count, rnti, line[size][level_idx],
                                     nodes != 0, mu);
      end

      $fwrite(out_fd, "%0d", frame);
      for (int size = 0; size < 2; size++) begin
        $fwrite(out_fd, " %0d %0d %0d %0d %0d %0d %0d %h", pass[size].found, pass[size].crc_abort,
                pass[size].line_abort, pass[size].in_line, pass[size].rnti_idx, pass[size].metric,
                pass[size].depth, pass[size].payload);
      end
      $fwrite(out_fd, "\n");
      frames++;
    end

    if (in_fd != 0) $fclose(in_fd);
    if (out_fd != 0) $fclose(out_fd);
    if (ref_trace_fd != 0) $fclose(ref_trace_fd);
    if (failed == 0) begin
      $write("LINE_DEFAULTS");
      for (int size = 0; size < 2; size++) begin
        for (int level = 0; level < LEVELS; level++) $write(" %h", LINE_DEFAULTS[size][level]);
      end
      $write("\n");
      $display("TEST bler PASS: %0d frames, DETECT_MARGIN %0d", frames, DETECT_MARGIN);
    end
    $finish;
  end

endmodule
