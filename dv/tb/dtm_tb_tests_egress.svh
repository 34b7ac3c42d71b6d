// =============================================================================
// dtm_tb_tests_egress.svh : egress delivery-order tests
// =============================================================================

// Two one-byte frames with the same payload byte reach one port from
// different ingresses and classes. The older one waits on a paused class, so
// the younger is sent first, and a longer frame of the younger's flow
// follows it. Every frame must be credited to its own flow.
task automatic test_one_byte_same_sig();
  localparam int unsigned HELD_CLASS = 2;
  localparam int unsigned OPEN_CLASS = 1;
  int unsigned              dst;
  int unsigned              held_src;
  int unsigned              open_src;
  frame_t                   held;
  frame_t                   twin;
  frame_t                   follower;
  logic        [       7:0] held_byte;
  logic        [BEAT_W-1:0] beat;
  watchdog_limit = 200000;
  dst            = 0;
  held_src       = P - 1;
  open_src       = 1;

  request_pause(dst, 8'(1 << HELD_CLASS));
  cycles(10);

  held      = make_frame(held_src, dst, 1, HELD_CLASS, 0);
  beat      = payload_beat(held.id, 0);
  held_byte = beat[7:0];
  send(held);
  wait_sources();
  cycles(200);

  // Frame IDs are drawn until one carries the same first byte
  do begin
    twin = make_frame(open_src, dst, 1, OPEN_CLASS, 0);
    beat = payload_beat(twin.id, 0);
  end while (beat[7:0] != held_byte);
  follower = make_frame(open_src, dst, BEAT_BYTES, OPEN_CLASS, 0);
  send(twin);
  send(follower);
  wait_sources();
  cycles(300);

  request_pause(dst, 8'h00);
  drain();
  finish_pass($sformatf("frames %0d and %0d share payload byte %02h", held.id, twin.id, held_byte));
endtask
