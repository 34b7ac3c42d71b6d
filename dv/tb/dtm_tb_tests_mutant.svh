// =============================================================================
// dtm_tb_tests_mutant.svh : counter carry test
// =============================================================================

// =============================================================================
// Counter read in the cycle of a carry
// =============================================================================

longint unsigned carry_reads;
logic            carry_pending;

// The carry is seen and preset inside the control unit, so this test is left
// out of the gate-level build.
`ifndef DTM_TB_GATE

// A low-word answer whose counter value was read while its carry was pending
always @(negedge clk) begin
  if (rst_n && carry_pending && u_dut.u_control.stage_answer &&
      u_dut.u_control.stage_sel.word < 12 && !u_dut.u_control.stage_sel.word[0]) begin
    carry_reads++;
  end
  carry_pending = rst_n && u_dut.u_control.u_counters.read_carry;
end

// The low half of RX_PKTS[0] is preloaded one short of its wrap, so the carry
// into the high half is pending for one cycle after the next frame. Low-word
// reads run back to back from a random phase until one captures the counter
// in that cycle. Every read must return the count before or after the frame.
task automatic test_counter_carry();
  logic        [31:0] high_start;
  logic        [31:0] low;
  logic        [31:0] high;
  longint unsigned    count_before;
  longint unsigned    count_after;
  longint unsigned    value;
  int unsigned        rounds;
  watchdog_limit = 400000;
  carry_reads    = 0;

  for (rounds = 0; rounds < 200 && carry_reads < 4; rounds++) begin
    cycles(40);
    high_start = 32'($urandom) & 32'h7fff_ffff;
    @(negedge clk);
    u_dut.u_control.u_counters.g_port[0].g_wide[0].u_count.low  = 32'hffff_ffff;
    u_dut.u_control.u_counters.g_port[0].g_wide[0].u_count.high = high_start;
    count_before = {high_start, 32'hffff_ffff};
    count_after  = count_before + 1;

    send(make_frame(0, 1, 64, $urandom % CLASSES, $urandom % PGS));
    cycles($urandom % 64);
    do begin
      read_counter64(reg_stat(0, OFS_RX_PKTS), value);
      if (value != count_before && value != count_after) begin
        fail($sformatf("RX_PKTS[0] read %h around its carry, expected %h or %h", value,
                       count_before, count_after));
      end
    end while (value != count_after);
    wait_sources();
  end

  if (carry_reads == 0) fail("no counter read fell in the cycle of a carry");
  test_over = 1'b1;
  $display("INFO %s: %0d reads in a carry cycle over %0d frames", test_name, carry_reads, rounds);
  $display("TEST %s PASS", test_name);
  $finish;
endtask

`endif

// =============================================================================
// Dispatch
// =============================================================================

task automatic run_test_mutant(string name, output bit found);
  found = 1'b1;
  case (name)
`ifndef DTM_TB_GATE
    "counter_carry": test_counter_carry();
    "counter_flush": test_counter_flush();
`endif
    default:         run_test_walker(name, found);
  endcase
endtask
