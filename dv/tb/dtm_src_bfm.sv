// =============================================================================
// dtm_src_bfm.sv : upstream pipeline source for one ingress port
// =============================================================================

module dtm_src_bfm
  import dtm_pkg::*;
  import dtm_tb_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input  logic                  clk,
    input  logic                  rst_n,
    output logic                  tvalid,
    input  logic                  tready,
    output logic     [BEAT_W-1:0] tdata,
    output logic     [KEEP_W-1:0] tkeep,
    output logic                  tlast,
    output in_user_t              tuser
);

  frame_t             current;
  bit                 active;
  int unsigned        beat;
  int unsigned        beats;
  int unsigned        wait_cycles;
  int unsigned        stall_left;
  logic        [63:0] sig;
  longint             credit;
  longint unsigned    first_cycle;

  // ---------------------------------------------------------------------------
  // Beat formatting
  // ---------------------------------------------------------------------------

  // Fields other than err are read on the first beat only, and err on the
  // last. With src_junk_user the other beats carry random sideband bits.
  function automatic in_user_t user_for(frame_t frame, int unsigned index, int unsigned count);
    in_user_t user;
    if (index == 0 || !src_junk_user[PORT]) begin
      user.sb.len   = LEN_W'(frame.len);
      user.sb.tc    = CLASS_W'(frame.tc);
      user.sb.pg    = PG_W'(frame.pg);
      user.sb.dest  = frame.dest;
      user.sb.mcast = frame.mcast;
    end else begin
      user.sb = sideband_t'({$urandom, $urandom});
    end
    if (index == count - 1) user.err = frame.err;
    else user.err = src_junk_user[PORT] ? 1'($urandom) : 1'b0;
    return user;
  endfunction

  task automatic drive_beat();
    logic [BEAT_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    bit                last;
    last = (beat == beats - 1);
    keep = last ? last_keep(current.bytes) : '1;
    data = payload_beat(current.id, beat);
    for (int b = 0; b < KEEP_W; b++) begin
      if (!keep[b]) data[8*b+:8] = 8'($urandom);
    end
    credit -= 1000 * longint'($countones(keep)) + ((beat == 0) ? 1000 * WIRE_OVERHEAD : 0);
    tvalid <= 1'b1;
    tdata  <= data;
    tkeep  <= keep;
    tlast  <= last;
    tuser  <= user_for(current, beat, beats);
  endtask

  // Cycles from the first beat's acceptance to that of beat n on the
  // schedule of an early head
  function automatic longint unsigned head_due(int unsigned n);
    return (longint'(n) * BEAT_MILLI) / src_rate_milli[PORT];
  endfunction

  // ---------------------------------------------------------------------------
  // Stream process
  // ---------------------------------------------------------------------------

  // A frame cut by reset is dropped here, and the source goes on with the
  // next frame of its queue, as Section 9 of the specification requires.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid <= 1'b0;
      tlast  <= 1'b0;
      active      = 1'b0;
      credit      = 0;
      wait_cycles = 0;
      stall_left  = 0;
    end else begin
      if (credit < longint'(BEAT_MILLI)) credit += src_rate_milli[PORT];
      if (tvalid && !tready) begin
        src_stall_cycles[PORT]++;
        if (beat != 0) sb.note_gap(current.id);
      end

      // Accepted beat
      if (tvalid && tready) begin
        if (tb_cycle >= window_start && tb_cycle < window_end) begin
          src_window_milli[PORT] += 1000 * $countones(tkeep) + (tlast ? 1000 * WIRE_OVERHEAD : 0);
        end
        if (beat == 0) begin
          sb.first_beat(current);
          first_cycle = tb_cycle;
        end
        sig = fold_beat(sig, tdata, tkeep);
        beat++;
        tvalid <= 1'b0;
        if (tlast) begin
          sb.last_beat(current, sig);
          src_frames_sent[PORT]++;
          active = 1'b0;
        end
      end

      // Next frame
      if (!active && src_queue[PORT].size() != 0) begin
        if (wait_cycles < src_queue[PORT][0].gap) begin
          wait_cycles++;
        end else if (credit >= 0) begin
          current     = src_queue[PORT].pop_front();
          active      = 1'b1;
          beat        = 0;
          beats       = (current.bytes + BEAT_BYTES - 1) / BEAT_BYTES;
          sig         = SIG_SEED;
          wait_cycles = 0;
          stall_left  = current.stall_cycles;
        end
      end

      // Next beat, with optional idle cycles and one long stall inside the frame
      if (active && (!tvalid || tready)) begin
        if (beat != 0 && beat == current.stall_beat && stall_left != 0) begin
          stall_left--;
          sb.note_gap(current.id);
        end else if (beat != 0 && current.head_beats != 0) begin
          // A beat driven now is accepted at the next edge
          if (beat < current.head_beats || tb_cycle + 1 >= first_cycle + head_due(beat)) begin
            drive_beat();
          end else if (src_rate_milli[PORT] < SPEED_MILLI[sb.act.speed[PORT]]) begin
            sb.note_gap(current.id);
          end
        end else if (credit < 0) begin
          // Pacing below the line rate of the port leaves idle cycles in the frame
          if (beat != 0 && src_rate_milli[PORT] < SPEED_MILLI[sb.act.speed[PORT]]) begin
            sb.note_gap(current.id);
          end
        end else if (beat == 0 || src_inner_idle_pct[PORT] == 0 ||
                     ($urandom % 100) >= src_inner_idle_pct[PORT]) begin
          drive_beat();
        end else begin
          sb.note_gap(current.id);
        end
      end
      src_active[PORT] = active;
    end
  end

endmodule
