`timescale 1ns / 1ps

package ftb_tb_pkg;

  import ftb_pkg::*;

  // drive at the falling edge, sample one unit before the rising edge
  localparam int SAMPLE_DELAY = 4;

  // sample points after the release of rst_ni at which every output must still be quiet
  localparam int RELEASE_SAMPLES = 2;

  // PERF registers from 0x100 on, by name
  localparam string PERF_NAMES[17] = '{
    "cycles", "rays", "emitted", "issued", "composited", "squashed", "enc_issue", "enc_window",
    "mlp_stall", "segments", "slot_cycles", "slots_peak", "bins_full", "bins_aged", "bin_peak",
    "terminated", "term_last"
  };

  // encoder cause counters from 0x144 on, which sum with PERF_ENC_ISSUE to PERF_ENC_WINDOW
  localparam string ENC_CAUSE_NAMES[5] = '{"enc_kill", "enc_held", "enc_gap", "enc_open", "enc_empty"};

  // marcher lane counters, a block of six a lane; the first four sum to PERF_CYCLES
  localparam string LANE_FIELD_NAMES[6] = '{"issue", "credit", "no_eligible", "no_thread", "points", "skips"};
  localparam int unsigned LANE_STATES = 4;

  // hint counters at 0x160 and 0x164, compared with the model's counts of the same names
  localparam string HINT_COUNT_NAMES[2] = '{"hinted", "hint_skipped"};

  // request counters of the two MLP heads at 0x168 and 0x16C, which sum to PERF_ISSUED
  localparam string HEAD_COUNT_NAMES[2] = '{"proposal", "main"};

  // cycles per window of the encoder issue fraction read during a frame
  localparam int unsigned ENC_WINDOW_CYCLES = 4000;

  int unsigned fail_count;
  string fail_first;

  function automatic void tb_fail(string msg);
    fail_count++;
    if (fail_count == 1) fail_first = msg;
    $display("TB_FAIL %0t: %s", $time, msg);
  endfunction

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  function automatic int unsigned pick_range(int unsigned lo, int unsigned hi);
    if (hi <= lo) return lo;
    return $urandom_range(hi, lo);
  endfunction

  function automatic string hex40(bit [39:0] value);
    return $sformatf("0x%010h", value);
  endfunction

  import "DPI-C" function void ftb_mlp_eval_head(input bit [511:0] feat, input bit head, output bit [63:0] result);

  `include "ftb_tb_apb.svh"
  `include "ftb_tb_axi.svh"
  `include "ftb_tb_mlp.svh"
  `include "ftb_tb_case.svh"
  `include "ftb_tb_env.svh"
  `include "ftb_tb_tests.svh"
  `include "ftb_tb_queue_tests.svh"
  `include "ftb_tb_fov_tests.svh"
  `include "ftb_tb_int8_tests.svh"
  `include "ftb_tb_hint_tests.svh"
  `include "ftb_tb_hint_err_tests.svh"
  `include "ftb_tb_hint_race_tests.svh"
  `include "ftb_tb_prop_tests.svh"

endpackage
