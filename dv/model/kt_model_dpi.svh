`ifndef KT_MODEL_DPI_SVH
`define KT_MODEL_DPI_SVH

// Array layouts and strides follow dv/model/kt_model.h: complex values interleave I and Q,
// h is [layer][antenna], y is [symbol][antenna], a and x are [row][column], mf and eq are
// [symbol][layer], at the maximum dimensions.

// STAGES
import "DPI-C" pure kt_dpi_rsqrt = function int kt_model_rsqrt(input int x);
import "DPI-C" pure kt_dpi_recip = function int kt_model_recip(input int x);

import "DPI-C" kt_dpi_ingress = function void kt_model_ingress(
    input int antennas, input int layers, input int h[2048], input int y[1536],
    output int exp_h, output int exp_y, output int clip_channel, output int clip_sample,
    output int zero_column, output int h_shifted[2048], output int y_shifted[1536]);

import "DPI-C" kt_dpi_gram = function void kt_model_gram(
    input int antennas, input int layers, input int h_shifted[2048], input int y_shifted[1536],
    input int exp_h, input int zero_column, input int noise_mant, input int noise_exp,
    output int a[512], output int mf[384], output int layer_exp[16], output int noise[16],
    output int noise_shift[16], output int mf_exp);

import "DPI-C" kt_dpi_chol = function void kt_model_chol(
    input int layers, input int a[512], output int x[512], output int inv_exp,
    output int loaded, output int failed);

import "DPI-C" kt_dpi_sme = function void kt_model_sme(
    input int layers, input int x[512], input int inv_exp, input int loaded, input int failed,
    input int mf[384], input int layer_exp[16], input int noise[16], input int noise_shift[16],
    input int mf_exp,
    input int exp_h, input int exp_y, input int modulation[16], input int llr_scale,
    output int eq[384], output int mu16[16], output int gain[16], output int gain_exp[16],
    output int rho[16], output int scale[16], output int shift[16]);

// equalization and gain with the error term b2 (Q0.32) of a passing step counted as noise
import "DPI-C" kt_dpi_sme_step = function void kt_model_sme_step(
    input int layers, input int x[512], input int inv_exp, input int loaded, input int failed,
    input int unsigned b2, input int mf[384], input int layer_exp[16], input int noise[16],
    input int noise_shift[16], input int mf_exp, input int exp_h, input int exp_y,
    input int modulation[16], input int llr_scale,
    output int eq[384], output int mu16[16], output int gain[16], output int gain_exp[16],
    output int rho[16], output int scale[16], output int shift[16]);

// Adaptive step (mode 1) or approximate initializer with Neumann terms (mode 2) of one
// subcarrier, returning 1 when the step passes. a and layer_exp come from kt_model_gram of the
// subcarrier and exp_h from its kt_model_ingress. base_x and base_inv_exp come from
// kt_model_chol of its base point, base_layer_exp from kt_model_gram of the base and
// base_exp_h from its kt_model_ingress (adaptive mode only). alpha and tau are the descriptor
// fields. x and inv_exp are the inverse as kt_model_chol gives it, b2 the error term in Q0.32
// and norm the weighted ||R||_F^2 in Q0.32.
import "DPI-C" kt_dpi_step = function int kt_model_step(
    input int layers, input int mode, input int terms, input int initializer, input int alpha,
    input int tau, input int a[512], input int layer_exp[16], input int exp_h,
    input int base_x[512], input int base_inv_exp, input int base_layer_exp[16],
    input int base_exp_h, output int x[512], output int inv_exp, output int unsigned b2,
    output longint unsigned norm);

import "DPI-C" pure kt_dpi_fault_entry = function int kt_model_fault_entry(
    input int layers, input int clip_channel, input int clip_sample, input int zero_column,
    input int loaded, input int failed);

import "DPI-C" kt_dpi_llr = function void kt_model_llr(
    input int x_i, input int x_q, input int mu16, input int scale, input int shift,
    input int modulation, input int erase, output int llr[8]);

// TRANSFORM-PRECODING IDFT
// One row of 12 rb_count points with I and Q interleaved, the rest of out zero. Returns 0, or -1
// and all zeros for an unsupported rb_count.
import "DPI-C" kt_dpi_idft = function int kt_model_idft(
    input int rb_count, input int in[6480], output int out[6480]);

// PRECODER EXPORT
// Subcarrier 6 of one RB. weights is [antenna][layer] with I and Q interleaved, the exported
// conj(W) at exponent weight_exp. Returns the RB header. words is the block as it lies in memory
// from its first byte (header, 15 zero words, B U weights), the rest zero.
import "DPI-C" kt_dpi_precoder = function int kt_model_precoder(
    input int antennas, input int layers, input int h_shifted[2048], input int exp_h,
    input int layer_exp[16], input int zero_column, input int clip_channel, input int x[512],
    input int inv_exp, input int loaded, input int failed, output int weights[2048],
    output int weight_exp);
import "DPI-C" kt_dpi_precoder_block = function int kt_model_precoder_block(
    input int antennas, input int layers, input int header, input int weights[2048],
    output int words[1040]);
import "DPI-C" pure kt_dpi_precoder_addr = function longint unsigned kt_model_precoder_addr(
    input longint unsigned base, input int antennas, input int layers, input int rb);

// MEMORY AND ERROR RANGES
import "DPI-C" kt_dpi_reset = function void kt_model_reset();
import "DPI-C" kt_dpi_mem_write_line = function void kt_model_mem_write_line(
    input longint unsigned addr, input bit [511:0] data);
import "DPI-C" kt_dpi_mem_read_line = function void kt_model_mem_read_line(
    input longint unsigned addr, output bit [511:0] data);
import "DPI-C" kt_dpi_mem_unwritten_reads = function longint unsigned kt_model_mem_unwritten_reads();
import "DPI-C" kt_dpi_err_clear = function void kt_model_err_clear();
import "DPI-C" kt_dpi_err_add = function void kt_model_err_add(
    input longint unsigned lo, input longint unsigned hi, input int is_write, input int resp);

// JOBS
import "DPI-C" kt_dpi_run_job = function int kt_model_run_job(
    input longint unsigned ring_base, input int ring_index);
import "DPI-C" kt_dpi_job_result = function int kt_model_job_result(
    input int job, output int job_id, output int code, output int detail,
    output longint unsigned addr, output int detail_known, output int addr_known,
    output int status_written, output int status_failed, output int halts, output int error_log);
import "DPI-C" kt_dpi_job_accepts = function int kt_model_job_accepts(
    input int job, input longint unsigned addr, input int detail);
import "DPI-C" kt_dpi_job_eq = function int kt_model_job_eq(
    input int job, input int sc, input int symbol, input int layer,
    output int x_i, output int x_q, output int erased);

// MODES
// caps holds the CAPS bits of the parts built; a descriptor asking for another is UNSUPPORTED.
import "DPI-C" kt_dpi_set_caps = function void kt_model_set_caps(input int caps);
// stepped is 1 for a subcarrier equalized with a passing step, and bound is its b
import "DPI-C" kt_dpi_job_bound = function int kt_model_job_bound(
    input int job, input int sc, output int stepped, output real bound);
// b2 and xe of a passing step; stepped is 0 where the subcarrier did not step or its step failed
import "DPI-C" kt_dpi_job_step = function int kt_model_job_step(
    input int job, input int sc, output int stepped, output int unsigned b2, output int inv_exp);
// quantization term of the error bound of a stepped subcarrier at one symbol, and the bound itself
import "DPI-C" kt_dpi_job_quant = function int kt_model_job_quant(
    input int job, input int sc, input int symbol, output real delta, output real q0);
import "DPI-C" pure kt_dpi_step_limit = function real kt_model_step_limit(
    input real b, input real delta, input real q0, input real own, input real exact);
// exact solution x* of the system the scheduler received, in LSBs of the 16-bit equalized symbol
import "DPI-C" kt_dpi_job_exact = function int kt_model_job_exact(
    input int job, input int sc, input int symbol, input int layer, output real x_i, output real x_q);

// averaged gain in Q0.16 and SINR in Q16.4 of a DFT-s-OFDM layer, 0 when there is none
import "DPI-C" kt_dpi_job_dfts_gain = function int kt_model_job_dfts_gain(
    input int job, input int layer, output int mu_bar16, output int rho_bar);

// EXPECTED BYTES
import "DPI-C" kt_dpi_expect_clear = function void kt_model_expect_clear();
import "DPI-C" kt_dpi_expect_line = function int kt_model_expect_line(
    input longint unsigned addr, output bit [511:0] data, output bit [63:0] mask);
import "DPI-C" kt_dpi_expect_lines = function int kt_model_expect_lines();
import "DPI-C" kt_dpi_expect_line_addr = function longint unsigned kt_model_expect_line_addr(input int n);

`endif
