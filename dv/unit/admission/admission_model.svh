// =============================================================================
// admission_model.svh : reference admission rules and exact counters
// =============================================================================

// -----------------------------------------------------------------------------
// Counters
// -----------------------------------------------------------------------------

int model_min_used[Ports][PGS];
int model_shared_used[Ports][PGS];
int model_shared_total;
int model_queue[Queues];
int model_slice[Slices];

typedef struct packed {
  logic       accept;
  logic       near_edge;
  logic       on_edge;
  logic       request_only;
  logic [7:0] reasons;
} decision_t;

task automatic model_reset();
  for (int i = 0; i < Ports; i++) begin
    for (int g = 0; g < PGS; g++) begin
      model_min_used[i][g]    = 0;
      model_shared_used[i][g] = 0;
    end
  end
  model_shared_total = 0;
  for (int q = 0; q < Queues; q++) model_queue[q] = 0;
  for (int s = 0; s < Slices; s++) model_slice[s] = 0;
endtask

function automatic int unsigned model_queue_cells(input int q);
  return model_queue[q];
endfunction

function automatic bit model_empty();
  if (model_shared_total != 0) return 1'b0;
  for (int i = 0; i < Ports; i++) begin
    for (int g = 0; g < PGS; g++) begin
      if (model_min_used[i][g] != 0 || model_shared_used[i][g] != 0) return 1'b0;
    end
  end
  for (int q = 0; q < Queues; q++) if (model_queue[q] != 0) return 1'b0;
  for (int s = 0; s < Slices; s++) if (model_slice[s] != 0) return 1'b0;
  return 1'b1;
endfunction

// -----------------------------------------------------------------------------
// Rules
// -----------------------------------------------------------------------------

function automatic int clamp0(input int value);
  return (value < 0) ? 0 : value;
endfunction

function automatic int target_port(input port_mask_t targets);
  for (int p = 0; p < Ports; p++) if (targets[p]) return p;
  return 0;
endfunction

// Tests one frame against counters moved by delta cells (and delta_descs
// descriptors). Returns the failing rules as a reason mask, zero when it fits.
function automatic logic [7:0] model_fit(input adm_req_t request, input int delta,
                                         input int delta_descs, output bit on_edge);
  int         n;
  int         i;
  int         g;
  int         c;
  int         q;
  int         s;
  int         free;
  int         pg_limit;
  int         queue_limit;
  int         min_used;
  int         shared_used;
  int         queue_used;
  int         slice_used;
  bit         lossless;
  logic [7:0] reasons;

  n = int'(request.cells);
  i = int'(request.src);
  g = int'(request.pg);
  c = int'(request.tc);
  q = CLASSES * target_port(request.targets) + c;
  s = target_port(request.targets) / 2;
  lossless = cfg.class_lossless[c];
  min_used = clamp0(model_min_used[i][g] + delta);
  shared_used = clamp0(model_shared_used[i][g] + delta);
  queue_used = clamp0(model_queue[q] + delta);
  slice_used = clamp0(model_slice[s] + delta_descs);
  free = int'(cfg.shared_size) - clamp0(model_shared_total + delta);
  pg_limit = free >>> cfg.pg_dt_shift[g];
  queue_limit = free >>> cfg.queue_dt_shift[c];

  on_edge = (min_used + n == int'(cfg.pg_min[g])) || (shared_used + n == pg_limit) ||
            (!lossless && (queue_used + n == queue_limit)) ||
            (!lossless && (slice_used + 1 == int'(cfg.slice_desc_limit)));

  reasons = '0;
  if (min_used + n <= int'(cfg.pg_min[g])) return reasons;
  if (shared_used + n > pg_limit) begin
    reasons[DROP_SHARED] = 1'b1;
    if (lossless) reasons[DROP_LOSSLESS] = 1'b1;
  end
  if (!lossless && queue_used + n > queue_limit) reasons[DROP_QUEUE] = 1'b1;
  if (!lossless && slice_used + 1 > int'(cfg.slice_desc_limit)) reasons[DROP_DESC] = 1'b1;
  return reasons;
endfunction

function automatic decision_t model_decide(input adm_req_t request);
  decision_t       decision;
  bit              edge_unused;
  logic      [7:0] hard;
  logic      [7:0] easy;

  decision = '0;
  if (request.bad_len) decision.reasons[DROP_LENGTH] = 1'b1;
  if (request.mcast) decision.reasons[DROP_MCAST] = 1'b1;
  else if (request.targets == '0) decision.reasons[DROP_EMPTY] = 1'b1;
  if (decision.reasons != '0) begin
    decision.request_only = 1'b1;
    return decision;
  end

  decision.reasons = model_fit(request, 0, 0, decision.on_edge);
  decision.accept = (decision.reasons == '0);

  // Within the slack the outcome may go either way
  hard = model_fit(request, int'(SlackCells), int'(SlackDescs), edge_unused);
  easy = model_fit(request, -int'(SlackCells), -int'(SlackDescs), edge_unused);
  decision.near_edge = ((hard == '0) != (easy == '0));
  return decision;
endfunction

function automatic logic [7:0] loose_reasons();
  logic [7:0] mask;
  mask                = '0;
  mask[DROP_SHARED]   = 1'b1;
  mask[DROP_QUEUE]    = 1'b1;
  mask[DROP_DESC]     = 1'b1;
  mask[DROP_LOSSLESS] = 1'b1;
  return mask;
endfunction

function automatic string reason_text(input logic [7:0] mask);
  string text;
  drop_e reason;
  text = "";
  for (int r = 0; r < 8; r++) begin
    reason = drop_e'(r);
    if (mask[r]) text = {text, (text == "") ? "" : " ", reason.name()};
  end
  return (text == "") ? "none" : text;
endfunction

// -----------------------------------------------------------------------------
// Charges and returns
// -----------------------------------------------------------------------------

task automatic model_charge(input adm_req_t request);
  int n;
  int i;
  int g;
  int p;
  n = int'(request.cells);
  i = int'(request.src);
  g = int'(request.pg);
  p = target_port(request.targets);
  if (model_min_used[i][g] + n <= int'(cfg.pg_min[g])) begin
    model_min_used[i][g] += n;
    admits_min++;
  end else begin
    model_shared_used[i][g] += n;
    model_shared_total += n;
  end
  model_queue[CLASSES*p+int'(request.tc)] += n;
  model_slice[p/2]++;
endtask

// Cells go back to the shared use of the group first, then to its minimum
task automatic model_return_group(input int i, input int g, input int cells);
  int from_shared;
  from_shared = (cells < model_shared_used[i][g]) ? cells : model_shared_used[i][g];
  model_shared_used[i][g] -= from_shared;
  model_shared_total -= from_shared;
  model_min_used[i][g] -= cells - from_shared;
  if (model_min_used[i][g] < 0) fail("testbench returned more cells than charged");
endtask

task automatic model_release(input release_t release_in);
  if (!release_in.valid) return;
  if (release_in.buf_cell) model_return_group(release_in.src, release_in.pg, 1);
  if (release_in.queue_cell) begin
    int q;
    q = CLASSES * int'(release_in.dst) + int'(release_in.tc);
    model_queue[q]--;
    if (model_queue[q] < 0) fail("testbench released a cell no queue held");
  end
endtask

task automatic model_return(input charge_ret_t ret);
  int p;
  if (!ret.valid) return;
  p = target_port(ret.targets);
  model_return_group(ret.src, ret.pg, ret.buf_cells);
  model_queue[CLASSES*p+int'(ret.tc)] -= int'(ret.queue_cells);
  if (ret.desc) model_slice[p/2]--;
  if (model_queue[CLASSES*p+int'(ret.tc)] < 0 || model_slice[p/2] < 0) begin
    fail("testbench returned more than charged");
  end
endtask

task automatic model_dequeue(input int p);
  model_slice[p/2]--;
  if (model_slice[p/2] < 0) fail("testbench dequeued more descriptors than charged");
endtask
