module ht_saif_window (
    input logic clk
);

  string path;
  bit enabled;
  bit opened;
  longint open_cycle;

  initial begin
    enabled = $value$plusargs("SAIF=%s", path);
    opened  = 1'b0;
  end

  // the dump opens on the first edge after the doorbell and the run ends when the first job is
  // done, because Verilator keeps counting toggles until $finish and ignores $dumpoff
  always @(posedge clk) begin
    if (enabled && ht_tb.env != null && ht_tb.env.jobs.size() > 0) begin
      if (!opened) begin
        opened = 1'b1;
        open_cycle = ht_tb.tbif.cycle;
        $dumpfile(path);
        $dumpvars(0, ht_tb.u_dut);
        $display("SAIF open at cycle %0d time %0t, doorbell at cycle %0d", open_cycle, $time,
                 ht_tb.env.jobs[0].doorbell_cycle);
      end else if (ht_tb.env.jobs[0].done) begin
        $display("SAIF close at cycle %0d time %0t, job done at cycle %0d, %0d cycles, %0d errors",
                 ht_tb.tbif.cycle, $time, ht_tb.env.jobs[0].done_cycle,
                 ht_tb.env.jobs[0].done_cycle - ht_tb.env.jobs[0].doorbell_cycle,
                 ht_tb_pkg::errors);
        $finish;
      end
    end
  end

endmodule

bind ht_tb ht_saif_window u_saif_window (.clk(clk));
