// =============================================================================
// dtm_mac_bfm.sv : MAC sink with pacing, stalls and pause
// =============================================================================

module dtm_mac_bfm
  import dtm_pkg::*;
  import dtm_tb_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    tvalid,
    output logic                    tready,
    input  logic      [ BEAT_W-1:0] tdata,
    input  logic      [ KEEP_W-1:0] tkeep,
    input  logic                    tlast,
    input  out_user_t               tuser,
    output logic      [CLASSES-1:0] pause_rx
);

  longint                       credit;
  bit                           in_frame;
  bit                           was_stalled;
  logic            [BEAT_W-1:0] held_data;
  logic            [KEEP_W-1:0] held_keep;
  logic                         held_last;
  out_user_t                    held_user;
  logic            [      63:0] sig;
  int unsigned                  bytes;
  bit                           frame_ecn;
  int unsigned                  beats_taken;
  longint unsigned              first_beat_cycle;
  longint unsigned              present_cycle;

  function automatic void check(bit condition, string what);
    if (!condition) fail($sformatf("egress %0d: %s", PORT, what));
  endfunction

  // ---------------------------------------------------------------------------
  // Ready from a byte credit bucket
  // ---------------------------------------------------------------------------

  // The bucket holds at most two beats, so a stalled MAC loses credit and
  // never runs above its line rate afterwards.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tready <= 1'b0;
      credit = 0;
    end else begin
      if (tvalid && tready) begin
        credit -= 1000 * $countones(tkeep) + (tlast ? 1000 * WIRE_OVERHEAD : 0);
      end
      if (credit < 2 * longint'(BEAT_MILLI)) credit += mac_rate_milli[PORT];
      tready <= !mac_hold[PORT] && credit >= longint'(BEAT_MILLI) &&
                (mac_stall_pct[PORT] == 0 || ($urandom % 100) >= mac_stall_pct[PORT]);
    end
  end

  // ---------------------------------------------------------------------------
  // Pause
  // ---------------------------------------------------------------------------

  // pause_rx comes from the MAC, so it keeps its value through a block reset.
  // Only the last change due in a cycle reaches the pin and the scoreboard.
  always @(posedge clk) begin
    logic [CLASSES-1:0] next_pause;
    bit                 changed;
    next_pause = (tb_cycle == 0) ? '0 : pause_rx;
    changed    = (tb_cycle == 0);
    while (pause_plan[PORT].size() != 0 && pause_plan[PORT][0].cycle <= tb_cycle) begin
      next_pause = pause_plan[PORT][0].value;
      changed    = 1'b1;
      void'(pause_plan[PORT].pop_front());
    end
    if (changed) begin
      pause_rx <= next_pause;
      sb.set_pause(PORT, next_pause);
    end
  end

  // ---------------------------------------------------------------------------
  // Frame checks and delivery
  // ---------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame    = 1'b0;
      was_stalled = 1'b0;
    end else begin
      if (was_stalled) begin
        check(tvalid, "tvalid dropped before its beat was taken");
        check(
            tdata === held_data && tkeep === held_keep && tlast === held_last &&
              tuser === held_user,
            "beat changed while stalled");
      end
      if (in_frame) check(tvalid, "idle cycle inside a frame");
      was_stalled = tvalid && !tready;
      held_data   = tdata;
      held_keep   = tkeep;
      held_last   = tlast;
      held_user   = tuser;

      if (tvalid && !in_frame) begin
        check(!$isunknown({tkeep, tlast, tuser}), "unknown control bits on a valid beat");
        in_frame    = 1'b1;
        present_cycle = tb_cycle;
        sig         = SIG_SEED;
        bytes       = 0;
        beats_taken = 0;
        frame_ecn   = tuser.ecn;
      end

      if (tvalid && tready) begin
        if (beats_taken == 0) first_beat_cycle = tb_cycle;
        beats_taken++;
        if (tlast) begin
          check(tkeep != '0 && ((tkeep & (tkeep + 1'b1)) == '0), $sformatf(
                "last beat tkeep %h not of the form 2**n-1", tkeep));
        end else begin
          check(tkeep == '1, $sformatf("tkeep %h on a beat that is not last", tkeep));
          check(!tuser.err, "error flag on a beat that is not last");
        end
        check(tuser.ecn == frame_ecn, "ECN changed inside a frame");
        sig = fold_beat(sig, tdata, tkeep);
        bytes += $countones(tkeep);
        if (tb_cycle >= window_start && tb_cycle < window_end) begin
          mac_window_bytes[PORT] += $countones(tkeep);
        end
        check(bytes <= MAX_FRAME + BEAT_BYTES, "frame longer than 9,216 bytes and one beat");
        if (tlast) begin
          if (tuser.err) begin
            sb.delivered_flagged(PORT, bytes, frame_ecn, first_beat_cycle, present_cycle);
            mac_flagged[PORT]++;
          end else begin
            check(bytes <= MAX_FRAME, "frame longer than 9,216 bytes");
            sb.delivered_frame(PORT, sig, bytes, frame_ecn, first_beat_cycle, present_cycle);
          end
          mac_frames[PORT]++;
          in_frame = 1'b0;
        end
      end
      mac_busy[PORT] = in_frame;
    end
  end

endmodule
