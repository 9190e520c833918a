// Equalized-symbol monitor on the link from the small-matrix engine to the demapper.
module kt_tb_re_mon
  import kt_pkg::*;
  import kt_tb_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   valid,
    input logic                                   ready,
    input logic             [       KtTagW-1:0]   tag,
    input logic             [        KtScW-1:0]   sc,
    input logic             [    KtSymbolW-1:0]   symbol,
    input kt_re_lane_t      [KtLanesPerBeat-1:0]  lane,
    input kt_ctx_t          [       KtTags-1:0]   ctx
);

  int    fd = 0;
  string path;
  int unsigned reported = 0;

  initial begin
    if ($value$plusargs("symbols=%s", path)) begin
      fd = $fopen(path, "w");
      if (fd == 0) $fatal(1, "[re_mon] cannot write %s", path);
    end
  end

  final if (fd != 0) $fclose(fd);

  function automatic void mismatch(input string text);
    re_errors++;
    if (reported++ < 16) $display("[re_mon] %s", text);
  endfunction

  always @(posedge clk)
    if (rst_n && valid && ready)
      for (int g = 0; g < KtLanesPerBeat; g++)
        if (lane[g].valid) begin
          automatic int unsigned job_id = ctx[tag].job_id;
          automatic int layer = lane[g].layer;
          // A signed member of this packed array prints wrongly under Verilator 5.052, so it goes through an int.
          automatic int dut_i = $signed(lane[g].x.i);
          automatic int dut_q = $signed(lane[g].x.q);
          int xi, xq, erased;
          re_total++;
          re_seen[job_id] = (re_seen.exists(job_id) ? re_seen[job_id] : 0) + 1;
          if (fd != 0) $fdisplay(fd, "%0d %0d %0d %0d %0d %0d", job_id, sc, symbol, layer, dut_i, dut_q);

          // model comparison
          if (!handle_of_id.exists(job_id))
            mismatch($sformatf("RE of unknown job ID %0d", job_id));
          else if (kt_model_job_eq(handle_of_id[job_id], sc, symbol, layer, xi, xq, erased) != 0) begin
            if (erased != lane[g].erase)
              mismatch($sformatf("job %0d sc %0d symbol %0d layer %0d: erase %0d, model %0d",
                                 job_id, sc, symbol, lane[g].layer, lane[g].erase, erased));
            else if (!erased && (xi != dut_i || xq != dut_q))
              mismatch($sformatf("job %0d sc %0d symbol %0d layer %0d: x (%0d, %0d), model (%0d, %0d)",
                                 job_id, sc, symbol, layer, dut_i, dut_q, xi, xq));
          end else begin
            automatic int index = find_job_id(job_id);
            if (index >= 0 && jobs[index].writes_once())
              mismatch($sformatf("job %0d sc %0d symbol %0d layer %0d: no such RE in the model",
                                 job_id, sc, symbol, lane[g].layer));
          end
        end
endmodule
