// =============================================================================
// dtm_tb_tests_early.svh : cut-through frames with an early head
// =============================================================================

// =============================================================================
// Early head at every port speed
// =============================================================================

localparam int unsigned EARLY_SRC = 0;
localparam int unsigned EARLY_DST = 1;
localparam int unsigned EARLY_SIDE = 2;
localparam int unsigned EARLY_LEN = 1518;
localparam int unsigned EARLY_HEAD = 12;
localparam int unsigned EARLY_FRAMES = 10;
localparam int unsigned EARLY_PHASES = 4;

// Speed code of every phase, and whether port 1 is still busy at each start
localparam int unsigned EARLY_CODES[EARLY_PHASES] = '{2, 3, 1, 0};
localparam int unsigned EARLY_GBPS[EARLY_PHASES] = '{25, 10, 50, 100};
localparam bit          EARLY_BUSY[EARLY_PHASES] = '{1'b0, 1'b0, 1'b1, 1'b0};

// Ingress 0 and egress 1 as seen at the pins
bit              early_watch = 1'b0;
int unsigned     early_phase;
longint unsigned early_arrival[logic [31:0]];
int unsigned     early_id[logic [31:0]];
bit              early_in_frame;
int unsigned     early_in_beat;
longint unsigned early_in_first;
int unsigned     early_late_beats;
int unsigned     early_off_plan;
bit              early_out_frame;
bit              early_out_own;
logic     [31:0] early_out_word;
int unsigned     early_out_beats;
int unsigned     early_out_bytes;
longint unsigned early_out_latency;
int unsigned     early_underruns[EARLY_PHASES];
int unsigned     early_intact[EARLY_PHASES];
longint unsigned early_worst[EARLY_PHASES];
longint unsigned early_best[EARLY_PHASES];

// Latest cycle after the first beat at which beat n may arrive at the line
// rate of the egress port (interface specification, Section 4.4)
function automatic longint unsigned early_line_due(int unsigned n);
  return (longint'(n) * BEAT_MILLI) / SPEED_MILLI[sb.act.speed[EARLY_DST]];
endfunction

always @(posedge clk) begin
  if (rst_n && early_watch) begin
    // Ingress beats against the line rate
    if (s_axis_tvalid[EARLY_SRC] && s_axis_tready[EARLY_SRC]) begin
      if (!early_in_frame) begin
        early_in_first = tb_cycle;
        early_in_beat  = 0;
        early_arrival[s_axis_tdata[EARLY_SRC][31:0]] = tb_cycle;
      end
      if (tb_cycle - early_in_first > early_line_due(early_in_beat)) early_late_beats++;
      if (tb_cycle - early_in_first !=
          ((early_in_beat < EARLY_HEAD) ? early_in_beat : early_line_due(early_in_beat))) begin
        early_off_plan++;
      end
      early_in_beat++;
      early_in_frame = !s_axis_tlast[EARLY_SRC];
    end

    // Egress frames, latency and underruns
    if (m_axis_tvalid[EARLY_DST] && !early_out_frame) begin
      early_out_frame = 1'b1;
      early_out_word  = m_axis_tdata[EARLY_DST][31:0];
      early_out_own   = early_arrival.exists(early_out_word);
      early_out_beats = 0;
      early_out_bytes = 0;
      if (early_out_own) begin
        early_out_latency = tb_cycle - early_arrival[early_out_word];
        if (early_out_latency > early_worst[early_phase]) early_worst[early_phase] = early_out_latency;
        if (early_out_latency < early_best[early_phase]) early_best[early_phase] = early_out_latency;
      end
    end
    if (m_axis_tvalid[EARLY_DST] && m_axis_tready[EARLY_DST]) begin
      early_out_beats++;
      early_out_bytes += $countones(m_axis_tkeep[EARLY_DST]);
      if (m_axis_tlast[EARLY_DST]) begin
        if (early_out_own && m_axis_tuser[EARLY_DST].err) begin
          early_underruns[early_phase]++;
          $display("%s", $sformatf({"INFO ct_early_head %0d Gb/s: frame %0d ended in an underrun ",
                                    "after %0d bytes, first beat presented %0d cycles after its ",
                                    "arrival"}, EARLY_GBPS[early_phase], early_id[early_out_word],
                                   early_out_bytes, early_out_latency));
        end else if (early_out_own && early_out_bytes == EARLY_LEN) begin
          early_intact[early_phase]++;
        end
        if (early_out_own) begin
          early_arrival.delete(early_out_word);
          early_id.delete(early_out_word);
        end
        early_out_frame = 1'b0;
      end
    end
  end
end

// The model is told that the frame may end in an underrun, so that every
// phase runs to its end. The monitor counts the underruns on the wire, and
// the test fails on any of them.
task automatic early_mark(frame_t frame);
  longint unsigned deadline;
  deadline = tb_cycle + 20000;
  while (!sb.frames.exists(frame.id)) begin
    @(posedge clk);
    if (tb_cycle > deadline) fail($sformatf("frame %0d of ingress %0d never started", frame.id,
                                            EARLY_SRC));
  end
  if (!sb.frames[frame.id].ct) begin
    fail($sformatf("frame %0d from ingress %0d to egress %0d was not cut through", frame.id,
                   EARLY_SRC, EARLY_DST));
  end
  early_id[head_word_of(frame.id)] = frame.id;
  sb.note_gap(frame.id);
endtask

// A stored frame of ingress 2 leaves port 1, and the early frame is sent
// once it has 1 to 16 beats left
task automatic early_busy_port();
  frame_t          side;
  int unsigned     beats;
  int unsigned     left;
  longint unsigned deadline;
  wait_port_idle(EARLY_DST);
  cycles(20);
  side = make_frame(EARLY_SIDE, EARLY_DST, 512 + $urandom % 1007, $urandom % CLASSES,
                    $urandom % PGS);
  send(side);
  beats    = (side.len + BEAT_BYTES - 1) / BEAT_BYTES;
  left     = 1 + $urandom % 16;
  deadline = tb_cycle + 20000;
  while (!(early_out_frame && !early_out_own && early_out_beats + left >= beats)) begin
    @(posedge clk);
    if (tb_cycle > deadline) begin
      fail($sformatf("stored frame %0d of ingress %0d did not leave egress %0d", side.id,
                     EARLY_SIDE, EARLY_DST));
    end
  end
endtask

// Ingress 0 cuts through to port 1 at one speed per phase. Each frame of
// 1,518 bytes sends its first 12 beats back to back and every later beat n
// at n beat times after its first beat, rounded down, so no beat arrives
// later than the line rate allows. The frames start into an idle port at
// 25, 10 and 100 Gb/s. At 50 Gb/s port 1 is finishing a stored frame of
// ingress 2 when each first beat arrives. Every frame must leave intact,
// with TX_UNDERRUN and TX_ERR 0 on every port and s_axis_tready high.
task automatic test_ct_early_head();
  string           failures;
  longint unsigned underruns_before;
  longint unsigned errors_before;
  logic     [31:0] word;
  watchdog_limit = 400000;
  drain_limit    = 100000;
  failures       = "";
  clear_stats();
  set_cut_through(EARLY_SRC, 16'(1) << EARLY_DST);
  commit();
  early_arrival.delete();
  early_id.delete();
  early_in_frame  = 1'b0;
  early_out_frame = 1'b0;
  early_phase     = 0;
  early_watch     = 1'b1;

  for (int phase = 0; phase < EARLY_PHASES; phase++) begin
    string           what;
    longint unsigned underruns_read;
    longint unsigned errors_read;
    what = $sformatf("%0d Gb/s", EARLY_GBPS[phase]);
    wait_port_idle(EARLY_DST);
    set_speed(EARLY_SRC, EARLY_CODES[phase]);
    set_speed(EARLY_DST, EARLY_CODES[phase]);
    set_speed(EARLY_SIDE, EARLY_CODES[phase]);
    commit();

    // Phase counters
    read_reg(reg_stat(EARLY_DST, OFS_TX_UNDERRUN), word);
    underruns_before = word;
    read_reg(reg_stat(EARLY_DST, OFS_TX_ERR), word);
    errors_before = word;
    early_phase                 = phase;
    early_underruns[phase]      = 0;
    early_intact[phase]         = 0;
    early_worst[phase]          = 0;
    early_best[phase]           = '1;
    early_late_beats            = 0;
    early_off_plan              = 0;
    src_stall_cycles[EARLY_SRC] = 0;

    // Early frames
    for (int n = 0; n < EARLY_FRAMES; n++) begin
      frame_t frame;
      if (EARLY_BUSY[phase]) begin
        early_busy_port();
      end else begin
        wait_port_idle(EARLY_DST);
        cycles(20 + $urandom % 40);
      end
      frame            = make_frame(EARLY_SRC, EARLY_DST, EARLY_LEN, $urandom % CLASSES,
                                    $urandom % PGS);
      frame.head_beats = EARLY_HEAD;
      send(frame);
      early_mark(frame);
      wait_sources_port(EARLY_SRC);
    end
    wait_sources();
    wait_port_idle(EARLY_DST);
    cycles(20);

    read_reg(reg_stat(EARLY_DST, OFS_TX_UNDERRUN), word);
    underruns_read = word - underruns_before;
    read_reg(reg_stat(EARLY_DST, OFS_TX_ERR), word);
    errors_read = word - errors_before;
    $display("%s", $sformatf({"RESULT ct_early_head %s: %0d frames, %0d underruns, %0d intact, ",
                              "first-beat latency %0d to %0d cycles, TX_UNDERRUN %0d, TX_ERR %0d, ",
                              "%0d late beats, %0d ingress stall cycles"},
                             what, EARLY_FRAMES, early_underruns[phase], early_intact[phase],
                             early_best[phase], early_worst[phase], underruns_read, errors_read,
                             early_late_beats, src_stall_cycles[EARLY_SRC]));

    // A late beat without a stall would mean the case was never reached
    if (src_stall_cycles[EARLY_SRC] != 0) begin
      failures = {failures, $sformatf("; %s: ingress %0d held a beat off for %0d cycles", what,
                                      EARLY_SRC, src_stall_cycles[EARLY_SRC])};
    end else if (early_late_beats != 0 || early_off_plan != 0) begin
      fail($sformatf("%s: %0d beats of ingress %0d arrived late and %0d off their schedule", what,
                     early_late_beats, EARLY_SRC, early_off_plan));
    end
    if (early_underruns[phase] != 0 || early_intact[phase] != EARLY_FRAMES ||
        underruns_read != 0 || errors_read != 0) begin
      failures = {failures, $sformatf(
                  "; %s: %0d of %0d frames ended in an underrun, %0d intact, TX_UNDERRUN %0d, TX_ERR %0d",
                  what, early_underruns[phase], EARLY_FRAMES, early_intact[phase], underruns_read,
                  errors_read)};
    end
  end
  early_watch = 1'b0;

  // Model counters, then the specification's figures
  drain();
  check_counters();
  for (int p = 0; p < P; p++) begin
    longint unsigned underruns_read;
    longint unsigned errors_read;
    read_reg(reg_stat(p, OFS_TX_UNDERRUN), word);
    underruns_read = word;
    read_reg(reg_stat(p, OFS_TX_ERR), word);
    errors_read = word;
    if (underruns_read != 0 || errors_read != 0) begin
      failures = {failures, $sformatf("; port %0d counted TX_UNDERRUN %0d and TX_ERR %0d", p,
                                      underruns_read, errors_read)};
    end
  end
  if (failures != "") fail({"cut-through frames with an early head and no late beat", failures});

  restore_defaults();
  finish_pass($sformatf("%0d early frames per phase at 25, 10, 50 and 100 Gb/s", EARLY_FRAMES));
endtask

// =============================================================================
// Dispatch
// =============================================================================

task automatic run_test_early(string name, output bit found);
  found = 1'b1;
  case (name)
    "ct_early_head": test_ct_early_head();
    default:         run_test_wait(name, found);
  endcase
endtask
