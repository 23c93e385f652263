// TEST HELPERS

function automatic real random_real(real low, real high);
  return test_random.uniform(low, high);
endfunction

function automatic int unsigned count_status(int unsigned status);
  int unsigned count = 0;
  foreach (dut_records[r]) if (dut_records[r].status() == status) count++;
  return count;
endfunction

// The record closest in frequency to hz, within tolerance, or null
function automatic cbd_record record_near(real hz, real tolerance = 300.0);
  cbd_record best = null;
  real best_distance = tolerance;
  foreach (dut_records[r]) begin
    real distance = hz_of_word(dut_records[r].frequency()) - hz;
    if (distance < 0) distance = -distance;
    if (distance <= best_distance) begin
      best = dut_records[r];
      best_distance = distance;
    end
  end
  return best;
endfunction

function automatic longint latest_burst_end();
  longint last = 0;
  for (int b = 0; b < cbd_chan_num_bursts(chan); b++) begin
    if (cbd_chan_burst_end(chan, b) > last) last = cbd_chan_burst_end(chan, b);
  end
  return last - chan_offset;
endfunction

// Three segments, one per mode, at one rate
task automatic three_mode_segments(int rate, int payload);
  set_segment(0, -14000.0, -6000.0, 0, rate, payload);
  set_segment(1, -5000.0, 5000.0, 1, rate, payload);
  set_segment(2, 6000.0, 14000.0, 2, rate, payload);
  commit_segments();
  set_ctrl(1'b1, 1'b1);
endtask

task automatic read_check(logic [11:0] addr, logic [31:0] expected, string what);
  logic [31:0] value;
  reg_read(addr, value);
  if (value !== expected)
    tb_error($sformatf("%s: read %08h, expected %08h", what, value, expected));
endtask

// Every readable register against its reset value, except those named in skip
task automatic check_reset_values(string what, logic [11:0] skip[$] = {});
  reg_info_t registers[$];
  register_table(BuildQpsk, BuildEsn0, registers);
  foreach (registers[r]) begin
    logic [31:0] value;
    logic [31:0] expected = registers[r].reset;
    if (registers[r].access == AccessWo || registers[r].addr inside {skip}) continue;
    if (registers[r].addr >= RegSegLow && registers[r].addr < RegSegCommit &&
        registers[r].addr[3:2] != 2'd2)
      expected = {{16{expected[15]}}, expected[15:0]};
    reg_read(registers[r].addr, value);
    if (value !== expected)
      tb_error($sformatf("%s: %s reads %08h, reset value %08h", what, registers[r].name, value,
                         expected));
  end
endtask

`include "cbd_test_modes.svh"
`include "cbd_test_moderate.svh"
`include "cbd_test_lost.svh"
`include "cbd_test_no_uw.svh"
`include "cbd_test_backpressure.svh"
`include "cbd_test_apb.svh"
`include "cbd_test_reset.svh"
`include "cbd_test_writes.svh"
`include "cbd_test_long_burst.svh"
`include "cbd_test_noise.svh"
`include "cbd_test_drop.svh"
`include "cbd_test_nominal.svh"
`include "cbd_test_oqpsk_timing.svh"
`include "cbd_test_capacity.svh"
`include "cbd_test_adjacent_bins.svh"
`include "cbd_test_ring_wrap.svh"
`include "cbd_test_band_edge.svh"
`include "cbd_test_stop_early.svh"
`include "cbd_test_stall_ring.svh"
`include "cbd_test_reset_idle.svh"
`include "cbd_test_random_start.svh"
`include "cbd_test_wake.svh"
`include "cbd_test_reset_traffic.svh"
`include "cbd_test_x_start.svh"
`include "cbd_test_slip.svh"
`include "cbd_test_half_symbol.svh"
`include "cbd_test_late_frames.svh"
`include "cbd_test_tone_full.svh"
`include "cbd_test_interrupts.svh"
`include "cbd_test_slip_record.svh"
`include "cbd_test_overrun.svh"
`include "cbd_test_write_tick.svh"
`include "cbd_test_capacity_two_frames.svh"
`include "cbd_test_uw_limit_low.svh"
`include "cbd_test_shoulder_neighbour.svh"
`include "cbd_test_preamble_line.svh"

task automatic run_test(string name);
  string seed_name = name;
  void'($value$plusargs("SEED_NAME=%s", seed_name));
  // Every test runs in a fork of its own, because Verilator inlines each task into its caller but
  // compiles a fork as a separate function. With every test in one function the C++ compiler took
  // over half an hour.
  case (name)
    "modes_4800": fork test_modes(seed_name, 4800); join
    "modes_2400": fork test_modes(seed_name, 2400); join
    "moderate": fork test_moderate(seed_name); join
    "lost": fork test_lost(seed_name); join
    "no_uw": fork test_no_uw(seed_name); join
    "backpressure": fork test_backpressure(seed_name); join
    "apb": fork test_apb(seed_name); join
    "reset": fork test_reset(seed_name); join
    "writes": fork test_writes(seed_name); join
    "long_burst": fork test_long_burst(seed_name); join
    "noise": fork test_noise(seed_name); join
    "drop": fork test_drop(seed_name); join
    "nominal": fork test_nominal(seed_name); join
    "oqpsk_timing": fork test_oqpsk_timing(seed_name); join
    "capacity": fork test_capacity(seed_name, 6); join
    "capacity_close": fork test_capacity(seed_name, 3, 1'b1); join
    "adjacent_bins": fork test_adjacent_bins(seed_name); join
    "ring_wrap": fork test_ring_wrap(seed_name); join
    "band_edge": fork test_band_edge(seed_name); join
    "stop_early": fork test_stop_early(seed_name); join
    "stall_ring": fork test_stall_ring(seed_name); join
    "reset_idle": fork test_reset_idle(seed_name); join
    "random_start": fork test_random_start(seed_name); join
    "wake": fork test_wake(seed_name); join
    "reset_traffic": fork test_reset_traffic(seed_name); join
    "x_start": fork test_x_start(seed_name); join
    "slip": fork test_slip(seed_name); join
    "half_symbol": fork test_half_symbol(seed_name); join
    "late_frames": fork test_late_frames(seed_name); join
    "tone_full": fork test_tone_full(seed_name); join
    "tone_full_alloc": fork test_tone_full_alloc(seed_name); join
    "interrupts": fork test_interrupts(seed_name); join
    "slip_record": fork test_slip_record(seed_name); join
    "reset_tone_full": fork test_reset_tone_full(seed_name); join
    "overrun": fork test_overrun(seed_name); join
    "reset_overrun": fork test_reset_overrun(seed_name); join
    "write_tick": fork test_write_tick(seed_name); join
    "capacity_two_frames": fork test_capacity_two_frames(seed_name); join
    "uw_limit_low": fork test_uw_limit_low(seed_name); join
    "shoulder_neighbour": fork test_shoulder_neighbour(seed_name); join
    "lone_line": fork test_lone_line(seed_name); join
    "busy_line": fork test_busy_line(seed_name); join
    default: $fatal(1, "tb_cbd_top: unknown test %s", name);
  endcase
endtask
