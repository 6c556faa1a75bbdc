// Knobs, shared state and reference arithmetic of the tmo_lms unit testbench.
package tb_lms_pkg;

  localparam int TERMS_MAX = 47;

  // QUEUE SIDE
  bit force_push_busy;
  bit force_draining;
  bit [1:0] force_lock;
  int reject_next;  // engine verdicts still to reject
  bit sync_req;  // a sync with sync_load at the next edge
  logic [63:0] sync_load;
  bit host_req;  // put a host entry into the queue at the next edge
  bit host_bank;
  logic [63:0] host_idx;
  bit beats_off;  // hold the count still

  // CAPTURE
  int cap_outcomes[$];  // 0 done, else a rejection code; empty means done
  bit cap_force_error;
  int cap_run_clocks;
  logic [23:0] cap_shift_val;
  int cap_bank_seen;
  logic [63:0] cap_start_seen;
  int cap_arms;

  // ALIGNMENT
  int aln_outcomes[$];  // 0 done, else 9, 10 or 11
  int aln_clocks;
  logic [9:0] aln_lag_val;
  logic [21:0] aln_delay_val;
  logic [23:0] aln_ginv_re_val;
  logic [23:0] aln_ginv_im_val;
  logic [31:0] aln_pwr_val;

  // ARITHMETIC STAND-IN
  logic [31:0] blk_errs[$];  // per block; empty means zero
  int whiten_outcomes[$];  // 0 done, 1 reject
  int core_clocks;
  bit core_vsat_val;
  int dc_gap;  // largest idle gap between terms
  int dc_hold;  // clocks from lms_dc_start to the first term
  longint dc_re[TERMS_MAX];
  longint dc_im[TERMS_MAX];
  logic [23:0] seen_shift;
  logic [34:0] seen_step;
  logic [2:0] seen_passes;
  int core_aborts;

  // BANKS
  logic signed [17:0] bank_re[2][64];
  logic signed [17:0] bank_im[2][64];
  int cf_writes[2];
  int cf_dropped;

  int model_errors;

  function automatic void clear_knobs();
    force_push_busy = 1'b0;
    force_draining  = 1'b0;
    force_lock      = 2'b00;
    reject_next     = 0;
    sync_req        = 1'b0;
    host_req        = 1'b0;
    beats_off       = 1'b0;
    cap_outcomes.delete();
    cap_force_error = 1'b0;
    cap_run_clocks  = 40;
    cap_shift_val   = 24'h98_5421;
    cap_arms        = 0;
    aln_outcomes.delete();
    aln_clocks      = 12;
    aln_lag_val     = 10'h3F1;
    aln_delay_val   = 22'h2F_F800;
    aln_ginv_re_val = 24'h81_2345;
    aln_ginv_im_val = 24'h01_F00D;
    aln_pwr_val     = 32'h0001_2345;
    blk_errs.delete();
    whiten_outcomes.delete();
    core_clocks   = 8;
    core_vsat_val = 1'b0;
    dc_gap        = 0;
    dc_hold       = 3;
    core_aborts   = 0;
    for (int term = 0; term < TERMS_MAX; term++) begin
      dc_re[term] = 0;
      dc_im[term] = 0;
    end
    cf_writes[0] = 0;
    cf_writes[1] = 0;
    cf_dropped   = 0;
    model_errors = 0;
  endfunction

  // REFERENCE
  function automatic longint sat18(longint value, ref bit sat);
    if (value > 131071) begin
      sat = 1'b1;
      return 131071;
    end
    if (value < -131072) begin
      sat = 1'b1;
      return -131072;
    end
    return value;
  endfunction

  // cand = sat_S18(c - ((c + 2^(L-1)) >>> L) + rnd_s(dc, 8)), L = max(LEAK_SHIFT, 7), dc with
  // 8 fractional bits
  function automatic longint ref_cand(longint c, longint dc, int leak, ref bit sat);
    int shift = (leak < 7) ? 7 : leak;
    longint rounded = (c + (longint'(1) << (shift - 1))) >>> shift;
    longint change = (dc + 128) >>> 8;
    return sat18(c - rounded + change, sat);
  endfunction

  // A change in coefficient LSB with a fraction that hits the rounding edges often
  function automatic longint rand_dc(int kind);
    longint whole;
    longint fraction;
    case ($urandom_range(0, 5))
      0: fraction = 127;
      1: fraction = 128;
      2: fraction = 0;
      3: fraction = 255;
      default: fraction = longint'($urandom_range(0, 255));
    endcase
    case (kind)
      0: whole = longint'($urandom_range(0, 8191)) - 4096;
      1: whole = longint'($urandom_range(0, 262143)) - 131072;
      2: whole = longint'($urandom_range(0, 1048575)) - 524288;
      3: return longint'({$urandom(), $urandom()}) >>> 7;  // anywhere in S57
      4: begin  // at the S21 clamp of the write-back
        case ($urandom_range(0, 3))
          0: whole = 1048575;
          1: whole = 1048576;
          2: whole = -1048576;
          default: whole = -1048577;
        endcase
      end
      default: return 0;
    endcase
    return whole * 256 + fraction;
  endfunction

endpackage
