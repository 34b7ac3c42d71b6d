// =============================================================================
// dtm_tb_tests_control.svh : queue counter flush test
// =============================================================================

// The flushes are watched inside the control unit, so this test is left out
// of the gate-level build.
`ifndef DTM_TB_GATE

// =============================================================================
// Queue counters read next to the sweep
// =============================================================================

int unsigned     flush_watched = 0;
bit              flush_live = 1'b0;
longint unsigned flush_forwards = 0;

// Flushes of the watched queue that follow a flush of the same queue in the
// cycle before, while its traffic runs
always @(negedge clk) begin
  if (rst_n && flush_live && u_dut.u_control.u_queue_counters.source.written &&
      32'(u_dut.u_control.u_queue_counters.flush_queue[1]) == flush_watched) begin
    flush_forwards++;
  end
end

// Enqueue and dequeue events of the watched queue at the control unit's
// inputs, as running totals in counter order, kept for the last few cycles
localparam int unsigned FlushHistory = 8;
localparam int unsigned FlushLag = 4;

int unsigned flush_offsets[4] = '{OFS_Q_ENQ_PKTS, OFS_Q_ENQ_BYTES, OFS_Q_DEQ_PKTS, OFS_Q_DEQ_BYTES};
longint unsigned flush_cycle = 0;
longint unsigned flush_seen[4] = '{default: 0};
longint unsigned flush_seen_at[FlushHistory][4];
longint unsigned flush_floor[$];
int              flush_counter[$];
longint unsigned flush_bounded = 0;
string           flush_late = "";

always @(negedge clk) begin
  if (rst_n && flush_live) begin
    int unsigned dst;
    int unsigned tc;
    dst = flush_watched / CLASSES;
    tc  = flush_watched % CLASSES;
    for (int s = 0; s < P; s++) begin
      if (u_dut.u_control.stream_valid[s] && u_dut.u_control.stream_ack[s][dst] &&
          32'(u_dut.u_control.stream_head[s].desc.tc) == tc) begin
        flush_seen[0] += 1;
        flush_seen[1] += 64'(u_dut.u_control.stream_head[s].desc.len);
      end
    end
    if (u_dut.u_control.deq_desc_valid[dst] && 32'(u_dut.u_control.deq_desc[dst].tc) == tc) begin
      flush_seen[2] += 1;
      flush_seen[3] += 64'(u_dut.u_control.deq_desc[dst].len);
    end
    flush_seen_at[flush_cycle%FlushHistory] = flush_seen;

    // Low word reads of the watched queue, against the events up to FlushLag
    // cycles before the address and up to the answer
    if (u_dut.u_control.s_axil_rvalid && u_dut.u_control.s_axil_rready &&
        flush_counter.size() != 0) begin
      longint unsigned floor;
      int              counter;
      floor   = flush_floor.pop_front();
      counter = flush_counter.pop_front();
      if (counter >= 0) begin
        longint unsigned value;
        value = 64'(u_dut.u_control.s_axil_rdata);
        flush_bounded++;
        if ((value < floor || value > flush_seen[counter]) && flush_late == "") begin
          flush_late = $sformatf("counter %0d of queue %0d read %0d, expected %0d to %0d",
                                 counter, flush_watched, value, floor, flush_seen[counter]);
        end
      end
    end
    if (u_dut.u_control.s_axil_arvalid && u_dut.u_control.s_axil_arready) begin
      int              counter;
      longint unsigned floor;
      counter = -1;
      floor   = 0;
      for (int k = 0; k < 4; k++) begin
        if (u_dut.u_control.s_axil_araddr == reg_queue(flush_watched, flush_offsets[k])) begin
          counter = k;
          if (flush_cycle >= FlushLag) begin
            floor = flush_seen_at[(flush_cycle-FlushLag)%FlushHistory][k];
          end
        end
      end
      flush_counter.push_back(counter);
      flush_floor.push_back(floor);
    end
    flush_cycle++;
  end
end

// One source sends to one queue at line rate while its enqueue and dequeue
// counters are read back to back from a random phase, so that register reads
// fall in the cycles before and after the sweep reaches the queue. Every read
// must lie between the last one and the traffic offered, and must hold every
// event that reached the control unit up to 4 cycles before its address. At
// the end each counter must equal the frames and bytes sent.
task automatic test_counter_flush();
  localparam int unsigned Counters = 4;
  localparam int unsigned MinForwards = 8;
  localparam int unsigned MaxFrames = 40000;
  localparam int unsigned Chunk = 8;
  int unsigned            offsets     [Counters] = '{
      OFS_Q_ENQ_PKTS, OFS_Q_ENQ_BYTES, OFS_Q_DEQ_PKTS, OFS_Q_DEQ_BYTES
  };
  string                  names       [Counters] = '{
      "Q_ENQ_PKTS", "Q_ENQ_BYTES", "Q_DEQ_PKTS", "Q_DEQ_BYTES"
  };
  longint unsigned        last        [Counters];
  longint unsigned        offered     [Counters];
  longint unsigned        value;
  int unsigned            src;
  int unsigned            dst;
  int unsigned            tc;
  int unsigned            queue;
  int unsigned            frames;
  int unsigned            reads;
  watchdog_limit = 4000000;

  src           = $urandom % P;
  dst           = (src + 1 + $urandom % (P - 1)) % P;
  tc            = $urandom % CLASSES;
  queue         = dst * CLASSES + tc;
  flush_watched = queue;
  for (int k = 0; k < Counters; k++) begin
    last[k]    = 0;
    offered[k] = 0;
  end

  // Traffic is topped up in chunks until enough reads met the sweep
  frames     = 0;
  reads      = 0;
  flush_live = 1'b1;
  while (flush_forwards < MinForwards) begin
    if (frames >= MaxFrames) begin
      fail($sformatf("%0d flushes next to the sweep of queue %0d after %0d frames, expected %0d",
                     flush_forwards, queue, frames, MinForwards));
    end
    if (src_queue[src].size() < Chunk) begin
      for (int n = 0; n < Chunk; n++) begin
        int unsigned len;
        len = 64 + $urandom % 64;
        send(make_frame(src, dst, len, tc, tc));
        frames++;
        offered[0] += 1;
        offered[1] += len;
        offered[2] += 1;
        offered[3] += len;
      end
    end
    for (int k = 0; k < Counters; k++) begin
      read_counter64(reg_queue(queue, offsets[k]), value);
      if (value < last[k] || value > offered[k]) begin
        fail($sformatf("%s[%0d] read %0d during traffic, expected %0d to %0d", names[k], queue,
                       value, last[k], offered[k]));
      end
      last[k] = value;
      reads++;
      cycles($urandom % 4);
    end
  end
  flush_live = 1'b0;
  if (flush_late != "") begin
    fail(flush_late);
  end
  if (flush_bounded == 0) begin
    fail("no counter read of the watched queue was checked against its events");
  end
  wait_sources();
  drain();

  // Every frame was enqueued and dequeued once, and no other queue counted
  for (int k = 0; k < Counters; k++) begin
    expect_counter64(reg_queue(queue, offsets[k]), exact(offered[k]),
                     $sformatf("%s[%0d]", names[k], queue), value);
  end
  for (int c = 0; c < CLASSES; c++) begin
    if (c == tc) continue;
    for (int k = 0; k < Counters; k++) begin
      expect_counter64(reg_queue(dst * CLASSES + c, offsets[k]), exact(0),
                       $sformatf("%s[%0d]", names[k], dst * CLASSES + c), value);
    end
  end
  finish_pass($sformatf(
              "%0d frames, %0d counter reads, %0d within %0d cycles of their events, %0d flushes next to the sweep",
              frames, reads, flush_bounded, FlushLag, flush_forwards));
endtask

`endif
