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
    input kt_ctx_t          [       KtTags-1:0]   ctx,
    input logic                                   step_valid,  // step response
    input kt_step_rsp_t                           step_info,
    input logic                                   step_last,
    input logic                                   sme_valid,  // equalization input
    input logic                                   sme_ready,
    input kt_eq_info_t                            sme_info,
    input logic                                   sme_last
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

  // STEP DECISIONS
  // The design's own decision is taken from the step response and the equalization input, and
  // the bound below is applied to the subcarriers that the design stepped, with its own b2.
  typedef struct {
    bit          pass;
    int unsigned b2;
    int          inv_exp;
  } step_rec_t;

  typedef struct {
    bit          stepped;
    int unsigned b2;
    int          lanes;
  } eq_rec_t;

  step_rec_t   step_seen[longint unsigned];
  eq_rec_t     eq_seen[longint unsigned];
  int unsigned step_reported = 0;

  function automatic longint unsigned sc_key(input int unsigned job_id, input int sc_index);
    return {20'd0, job_id, 12'(sc_index)};
  endfunction

  function automatic void step_mismatch(input string text);
    step_errors++;
    if (step_reported++ < 16) $display("[re_mon] %s", text);
  endfunction

  // only jobs whose every subcarrier the model predicts
  function automatic bit predicted(input int unsigned job_id);
    int index = find_job_id(job_id);
    return handle_of_id.exists(job_id) && index >= 0 && jobs[index].writes_once();
  endfunction

  function automatic void step_response(input int unsigned job_id, input int sc_index, input bit pass,
                                        input int unsigned b2, input int inv_exp);
    int stepped, model_exp;
    int unsigned model_b2;
    step_seen[sc_key(job_id, sc_index)] = '{pass: pass, b2: b2, inv_exp: inv_exp};
    if (!predicted(job_id)) return;
    steps_checked++;
    if (kt_model_job_step(handle_of_id[job_id], sc_index, stepped, model_b2, model_exp) == 0)
      step_mismatch($sformatf("job %0d sc %0d: step response where the model has no step", job_id, sc_index));
    else if (pass != stepped)
      step_mismatch($sformatf("job %0d sc %0d: step pass %0d (b2 %0d), model %0d", job_id, sc_index, pass, b2,
                              stepped));
    else if (pass && (b2 != model_b2 || inv_exp != model_exp))
      step_mismatch($sformatf("job %0d sc %0d: step b2 %0d xe %0d, model b2 %0d xe %0d", job_id, sc_index, b2,
                              inv_exp, model_b2, model_exp));
  endfunction

  // A subcarrier is stepped when its step passed: it is not promoted and carries the step's b2.
  // One without a step response is a base point or in exact mode and carries b2 = 0.
  function automatic void eq_input(input int unsigned job_id, input int sc_index, input bit promoted,
                                   input int unsigned b2);
    longint unsigned key = sc_key(job_id, sc_index);
    bit has_step = step_seen.exists(key);
    bit stepped = has_step && step_seen[key].pass;
    eq_seen[key] = '{stepped: has_step && !promoted, b2: b2, lanes: 0};
    if (!predicted(job_id)) begin
      step_seen.delete(key);
      return;
    end
    if (has_step && promoted == stepped)
      step_mismatch($sformatf("job %0d sc %0d: promoted %0d after a step with pass %0d", job_id, sc_index, promoted,
                              stepped));
    else if (!has_step && promoted)
      step_mismatch($sformatf("job %0d sc %0d: promoted without a step response", job_id, sc_index));
    else if (b2 != (stepped ? step_seen[key].b2 : 0))
      step_mismatch($sformatf("job %0d sc %0d: b2 %0d into the small-matrix engine, step response %0d", job_id,
                              sc_index, b2, stepped ? step_seen[key].b2 : 0));
    step_seen.delete(key);
  endfunction

  always @(posedge clk)
    if (rst_n) begin
      if (step_valid && step_last)
        step_response(ctx[step_info.tag].job_id, step_info.sc, step_info.pass, step_info.step_err,
                      int'(step_info.inv_exp));
      if (sme_valid && sme_ready && sme_last)
        eq_input(ctx[sme_info.gram.flags.tag].job_id, sme_info.gram.flags.sc, sme_info.promoted, sme_info.step_err);
    end

  // BOUND MONITOR
  // The layers of one RE of a stepped subcarrier are gathered, then the vector is held to
  // ||x - x*|| <= beta ||x*|| + q0, and <= (beta ||x|| + q0) / (1 - beta) where beta < 1, with
  // beta = b + delta, x* the model's exact solution of the same system, and delta and q0 the
  // quantization term from the model's roundings of the step. Everything is in LSBs of x.
  typedef struct {
    real err2;
    real own2;
    real exact2;
    bit  saturated;
    int  count;
  } bound_acc_t;

  bound_acc_t  gathered[longint unsigned];
  int unsigned bound_reported = 0;

  function automatic void bound_lane(input int unsigned job_id, input int handle, input int sc_index,
                                     input int symbol_index, input int layer, input int dut_i,
                                     input int dut_q);
    int index;
    real b, ref_i, ref_q, delta, q0;
    longint unsigned key = {16'd0, job_id, 12'(sc_index), 4'(symbol_index)};
    longint unsigned eq_key = sc_key(job_id, sc_index);
    if (!eq_seen.exists(eq_key)) return;
    index = find_job_id(job_id);
    if (index >= 0 && ++eq_seen[eq_key].lanes == 12 * int'(jobs[index].layers)) begin
      eq_seen[eq_key].lanes = -1;  // last lane of the subcarrier
    end
    if (!eq_seen[eq_key].stepped) begin
      if (eq_seen[eq_key].lanes < 0) eq_seen.delete(eq_key);
      return;
    end
    b = $sqrt(real'(eq_seen[eq_key].b2) / 4294967296.0);
    if (eq_seen[eq_key].lanes < 0) eq_seen.delete(eq_key);
    if (kt_model_job_exact(handle, sc_index, symbol_index, layer, ref_i, ref_q) == 0) return;
    if (!gathered.exists(key)) gathered[key] = '{err2: 0.0, own2: 0.0, exact2: 0.0, saturated: 0, count: 0};
    gathered[key].err2 += (real'(dut_i) - ref_i) ** 2 + (real'(dut_q) - ref_q) ** 2;
    gathered[key].own2 += real'(dut_i) ** 2 + real'(dut_q) ** 2;
    gathered[key].exact2 += ref_i ** 2 + ref_q ** 2;
    if (dut_i == 32767 || dut_i == -32767 || dut_q == 32767 || dut_q == -32767) gathered[key].saturated = 1;
    gathered[key].count++;
    if (index < 0 || gathered[key].count < int'(jobs[index].layers)) return;

    // a step that the design passes and the model fails has no quantization term in the model
    if (kt_model_job_quant(handle, sc_index, symbol_index, delta, q0) == 0) begin
      if (predicted(job_id))
        step_mismatch($sformatf("job %0d sc %0d: stepped by the design, no passing step in the model", job_id,
                                sc_index));
    end else if (!gathered[key].saturated) begin
      real error = $sqrt(gathered[key].err2);
      real limit = kt_model_step_limit(b, delta, q0, $sqrt(gathered[key].own2), $sqrt(gathered[key].exact2));
      // the same error against a fixed term in U and ||x|| alone, for comparison only
      real fixed = (b / (1.0 - b) + real'(jobs[index].layers) / 2048.0) * $sqrt(gathered[key].own2) +
          $sqrt(real'(jobs[index].layers));
      bound_checked++;
      if (error / limit > bound_worst) bound_worst = error / limit;
      if (error / fixed > bound_worst_fixed) bound_worst_fixed = error / fixed;
      if (error > limit) begin
        bound_errors++;
        if (bound_reported++ < 16)
          $display("[re_mon] job %0d sc %0d symbol %0d: error %0.2f above bound %0.2f (b %0.5f)",
                   job_id, sc_index, symbol_index, error, limit, b);
      end
    end
    gathered.delete(key);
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

          // flagged and erased layers belong to the vector as well
          if (handle_of_id.exists(job_id))
            bound_lane(job_id, handle_of_id[job_id], sc, symbol, layer, dut_i, dut_q);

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
