module tb_bler;

  import ht_pkg::*;
  import ht_ref_pkg::*;

  // one candidate a line: frame, A, level, RNTI count, four RNTIs in hex, then E characters
  // that carry the raw 6-bit LLRs as '0' + (llr + 32)
  localparam byte LLR_CHAR_BASE = 8'd48;
  localparam int LLR_OFFSET = 32;

  string in_path;
  string out_path;
  int list_size;
  int in_fd;
  int out_fd;
  int frames;
  int failed;

  initial begin
    failed = 0;
    frames = 0;
    if (!$value$plusargs("LIST=%d", list_size)) list_size = LIST;
    if (!$value$plusargs("IN=%s", in_path) || !$value$plusargs("OUT=%s", out_path)) begin
      $display("TEST bler FAIL: +IN= and +OUT= are needed");
      failed = 1;
    end else if (list_size != 2 && list_size != LIST) begin
      $display("TEST bler FAIL: +LIST=%0d, only 2 and %0d exist", list_size, LIST);
      failed = 1;
    end else begin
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
      logic [5:0] e_llr[$];
      logic signed [7:0] d[NMAX];
      pass_result_t pass;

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
      if (text.len() != int'(code.e)) begin
        $display("TEST bler FAIL: frame %0d holds %0d LLRs, E = %0d", frame, text.len(), code.e);
        failed = 1;
        break;
      end

      e_llr.delete();
      for (int k = 0; k < text.len(); k++) begin
        e_llr.push_back(LLR_IN_W'(int'(text.getc(k)) - int'(LLR_CHAR_BASE) - LLR_OFFSET));
      end

      ref_recover(code, e_llr, d);
      pass = ref_decode_pass(code, d, list_size == LIST, rnti_count, rnti);

      $fdisplay(out_fd, "%0d %0d %0d %0d %0d %0d %h", frame, pass.found, pass.crc_abort,
                pass.rnti_idx, pass.metric, pass.depth, pass.payload);
      frames++;
    end

    if (in_fd != 0) $fclose(in_fd);
    if (out_fd != 0) $fclose(out_fd);
    if (failed == 0) $display("TEST bler PASS: %0d frames at L=%0d", frames, list_size);
    $finish;
  end

endmodule
