// =============================================================================
// dtm_sched_model.svh : deficit round robin reference for one port
// =============================================================================

// Frame lengths of each class are queued in service order. The round visits
// the classes in ascending order and passes over those that are not members,
// so strict and idle classes take no part.
localparam int unsigned DWRR_MIN_QUANTUM = 64;

int unsigned dwrr_queue[CLASSES][$];
longint unsigned dwrr_served[CLASSES];
longint unsigned dwrr_deficit[CLASSES];
bit dwrr_ran_dry;

function automatic void dwrr_clear();
  for (int c = 0; c < CLASSES; c++) begin
    dwrr_queue[c].delete();
    dwrr_served[c]  = 0;
    dwrr_deficit[c] = 0;
  end
  dwrr_ran_dry = 1'b0;
endfunction

// Serves the member classes until budget bytes have left or a member queue
// runs dry. A class that runs dry has its deficit cleared, as in Section 5.1,
// and is flagged because its queue was meant to stay backlogged.
function automatic void dwrr_serve(logic [CLASSES-1:0] members, int unsigned quantum[CLASSES],
                                   longint unsigned budget);
  longint unsigned total;
  int unsigned     turn;
  total = 0;
  turn  = 0;
  while (total < budget && !dwrr_ran_dry) begin
    if (members[turn]) begin
      if (dwrr_queue[turn].size() == 0) begin
        dwrr_deficit[turn] = 0;
        dwrr_ran_dry       = 1'b1;
        break;
      end
      dwrr_deficit[turn] += (quantum[turn] < DWRR_MIN_QUANTUM) ? DWRR_MIN_QUANTUM : quantum[turn];
      while (dwrr_queue[turn].size() != 0 && dwrr_deficit[turn] >= dwrr_queue[turn][0] &&
             total < budget) begin
        int unsigned len;
        len = dwrr_queue[turn].pop_front();
        dwrr_deficit[turn] -= len;
        dwrr_served[turn] += len;
        total += len;
      end
      if (dwrr_queue[turn].size() == 0) dwrr_deficit[turn] = 0;
    end
    turn = (turn + 1) % CLASSES;
  end
endfunction
