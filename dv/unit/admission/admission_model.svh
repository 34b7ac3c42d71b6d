// =============================================================================
// admission_model.svh : reference admission rules and exact counters
// =============================================================================

// -----------------------------------------------------------------------------
// Counters
// -----------------------------------------------------------------------------

localparam int unsigned SliceCapacity = Lanes * CFG.lane_descs;
localparam int unsigned WredTol = 2;

typedef enum int {
  RULE_EARLY,
  RULE_MIN,
  RULE_SHARED_LOSSLESS,
  RULE_SHARED_LOSSY,
  RULE_HEADROOM,
  RULE_DROP
} rule_e;

int model_min_used[Ports][PGS];
int model_shared_used[Ports][PGS];
int model_headroom_used[Ports][PGS];
int model_shared_total;
int model_queue[Queues];
int model_slice[Slices];
int model_port_descs[Ports];
longint model_avg[Queues];
int unsigned model_sweep;

// Outcome of one frame. sure: targets that must be admitted; maybe: targets
// whose WRED draw decides; mark: admitted targets that may carry the mark.
typedef struct {
  rule_e      rule;
  port_mask_t targets;
  port_mask_t sure;
  port_mask_t maybe;
  port_mask_t mark;
  port_mask_t queue_fail;
  port_mask_t desc_fail;
  drop_e      early;
  bit         on_edge;
  bit         near_edge;
} decision_t;

task automatic model_reset();
  for (int i = 0; i < Ports; i++) begin
    for (int g = 0; g < PGS; g++) begin
      model_min_used[i][g]      = 0;
      model_shared_used[i][g]   = 0;
      model_headroom_used[i][g] = 0;
    end
    model_port_descs[i] = 0;
  end
  model_shared_total = 0;
  for (int q = 0; q < Queues; q++) begin
    model_queue[q] = 0;
    model_avg[q]   = 0;
  end
  for (int s = 0; s < Slices; s++) model_slice[s] = 0;
  model_sweep = 0;
endtask

function automatic bit model_empty();
  if (model_shared_total != 0) return 1'b0;
  for (int i = 0; i < Ports; i++) begin
    if (model_port_descs[i] != 0) return 1'b0;
    for (int g = 0; g < PGS; g++) begin
      if (model_min_used[i][g] != 0 || model_shared_used[i][g] != 0 ||
          model_headroom_used[i][g] != 0)
        return 1'b0;
    end
  end
  for (int q = 0; q < Queues; q++) if (model_queue[q] != 0) return 1'b0;
  for (int s = 0; s < Slices; s++) if (model_slice[s] != 0) return 1'b0;
  return 1'b1;
endfunction

// One queue of the averaging sweep per cycle
task automatic model_sweep_step();
  longint target;
  int q;
  q = int'(model_sweep % Queues);
  target = longint'(model_queue[q]) * 256;
  model_avg[q] = model_avg[q] + ((target - model_avg[q]) >>> cfg.wred_weight);
  model_sweep++;
endtask

function automatic int model_avg_cells(input int q);
  return int'(model_avg[q] >>> 8);
endfunction

function automatic real wred_probability(input int q);
  longint excess;
  longint product;
  int c;
  c = q % CLASSES;
  excess = longint'(model_avg_cells(q)) - longint'(cfg.wred_min[c]);
  if (excess < 0) return 0.0;
  product = excess * longint'(cfg.wred_slope[c]);
  if (product > 65535) product = 65535;
  return real'(product) / 65536.0;
endfunction

// -----------------------------------------------------------------------------
// Rules
// -----------------------------------------------------------------------------

function automatic int clamp0(input int value);
  return (value < 0) ? 0 : value;
endfunction

function automatic bit desc_short(input int delta_descs);
  for (int s = 0; s < Slices; s++) begin
    if (int'(SliceCapacity) - clamp0(model_slice[s] + delta_descs) < int'(cfg.desc_reserve))
      return 1'b1;
  end
  return 1'b0;
endfunction

function automatic int model_free(input int delta);
  return clamp0(int'(cfg.shared_size) - clamp0(model_shared_total + delta));
endfunction

// Evaluates a frame against counters moved by delta cells and delta_descs
// descriptors, the way the unit would if its counters lagged by that much
function automatic decision_t model_eval(input adm_req_t request, input int delta,
                                         input int delta_descs);
  decision_t d;
  int        n;
  int        i;
  int        g;
  int        c;
  int        free;
  int        pg_limit;
  int        queue_limit;
  int        hr_limit;
  int        min_used;
  int        shared_used;
  int        hr_used;
  bit        lossless;
  bit        ecn_enabled;

  d = '{rule: RULE_EARLY, early: DROP_NONE, default: '0};
  d.targets = request.targets;
  if (request.bad_len) d.early = DROP_LENGTH;
  else if (request.targets == '0) d.early = DROP_EMPTY;
  if (d.early != DROP_NONE) return d;

  n = int'(request.cells);
  i = int'(request.src);
  g = int'(request.pg);
  c = int'(request.tc);
  lossless = cfg.class_lossless[c];
  ecn_enabled = cfg.class_ecn[c];
  min_used = clamp0(model_min_used[i][g] + delta);
  shared_used = clamp0(model_shared_used[i][g] + delta);
  hr_used = clamp0(model_headroom_used[i][g] + delta);
  free = model_free(delta);
  pg_limit = free >>> cfg.pg_dt_shift[g];
  queue_limit = free >>> cfg.queue_dt_shift[c];
  hr_limit = int'(cfg.pg_headroom[g]) >>> cfg.port_speed[i];

  d.on_edge = (min_used + n == int'(cfg.pg_min[g])) || (shared_used + n == pg_limit) ||
              (lossless && hr_used + n == hr_limit);

  if (min_used + n <= int'(cfg.pg_min[g])) begin
    d.rule = RULE_MIN;
    d.sure = request.targets;
    return d;
  end

  if (shared_used + n <= pg_limit) begin
    if (lossless) begin
      d.rule = RULE_SHARED_LOSSLESS;
      d.sure = request.targets;
      return d;
    end
    d.rule = RULE_SHARED_LOSSY;
    for (int p = 0; p < Ports; p++) begin
      int q;
      int a;
      int lo;
      int hi;
      if (!request.targets[p]) continue;
      q = CLASSES * p + c;
      if (clamp0(model_queue[q] + delta) + n == queue_limit ||
          clamp0(model_slice[p/2] + delta_descs) + 1 == int'(cfg.slice_desc_limit) ||
          clamp0(model_port_descs[p] + delta_descs) + 1 == int'(cfg.port_desc_limit)) begin
        d.on_edge = 1'b1;
      end
      if (clamp0(model_queue[q] + delta) + n > queue_limit) begin
        d.queue_fail[p] = 1'b1;
        continue;
      end
      if (clamp0(model_slice[p/2] + delta_descs) + 1 > int'(cfg.slice_desc_limit) ||
          clamp0(model_port_descs[p] + delta_descs) + 1 > int'(cfg.port_desc_limit)) begin
        d.desc_fail[p] = 1'b1;
        continue;
      end

      // WRED, with the thresholds blurred by the tolerance of the average
      a  = model_avg_cells(q);
      lo = int'(cfg.wred_min[c]);
      hi = int'(cfg.wred_max[c]);
      if (hi == 0 || (a + int'(WredTol) < lo && a + int'(WredTol) < hi)) begin
        d.sure[p] = 1'b1;
      end else if (a >= hi + int'(WredTol)) begin
        ;
      end else if (ecn_enabled && a + int'(WredTol) < hi) begin
        d.sure[p] = 1'b1;
        d.mark[p] = 1'b1;
      end else begin
        d.maybe[p] = 1'b1;
        if (ecn_enabled) d.mark[p] = 1'b1;
      end
    end
    return d;
  end

  if (lossless && hr_used + n <= hr_limit) begin
    d.rule = RULE_HEADROOM;
    d.sure = request.targets;
    return d;
  end

  d.rule = RULE_DROP;
  return d;
endfunction

function automatic decision_t model_decide(input adm_req_t request);
  decision_t decision;
  decision_t hard;
  decision_t easy;
  decision = model_eval(request, 0, 0);
  if (decision.rule == RULE_EARLY) return decision;

  // Within the slack the outcome may go either way
  hard = model_eval(request, int'(SlackCells), int'(SlackDescs));
  easy = model_eval(request, -int'(SlackCells), -int'(SlackDescs));
  decision.near_edge = (hard.rule != easy.rule) || (hard.sure != easy.sure) ||
                       (hard.rule != decision.rule) || (hard.sure != decision.sure);
  return decision;
endfunction

// Reason of the refused targets: the first failed check in rule order
function automatic drop_e expected_reason(input decision_t d, input adm_req_t request,
                                          input port_mask_t refused);
  if (d.rule == RULE_EARLY) return d.early;
  if (refused == '0) return DROP_NONE;
  if (d.rule == RULE_DROP) return cfg.class_lossless[request.tc] ? DROP_LOSSLESS : DROP_SHARED;
  if ((refused & d.queue_fail) != '0) return DROP_QUEUE;
  if ((refused & d.desc_fail) != '0) return DROP_DESC;
  return DROP_WRED;
endfunction

function automatic logic [7:0] loose_reasons();
  logic [7:0] mask;
  mask                = '0;
  mask[DROP_NONE]     = 1'b1;
  mask[DROP_SHARED]   = 1'b1;
  mask[DROP_QUEUE]    = 1'b1;
  mask[DROP_DESC]     = 1'b1;
  mask[DROP_LOSSLESS] = 1'b1;
  mask[DROP_WRED]     = 1'b1;
  return mask;
endfunction

function automatic string rule_text(input rule_e rule);
  return rule.name();
endfunction

// -----------------------------------------------------------------------------
// XOFF reference
// -----------------------------------------------------------------------------

function automatic int xoff_point(input int g);
  int limit;
  int point;
  limit = model_free(0) >>> cfg.pg_dt_shift[g];
  point = (int'(cfg.pg_xoff[g]) < limit) ? int'(cfg.pg_xoff[g]) : limit;
  return (point < 1) ? 1 : point;
endfunction

function automatic int xon_level(input int g);
  int level;
  level = xoff_point(g) - int'(cfg.xon_hyst);
  return (level < 1) ? 1 : level;
endfunction

function automatic bit xoff_trigger(input int i, input int g);
  if (!cfg.class_lossless[g]) return 1'b0;
  return model_headroom_used[i][g] > 0 || model_shared_used[i][g] >= xoff_point(g) ||
      desc_short(0);
endfunction

function automatic bit xoff_calm(input int i, input int g);
  return model_headroom_used[i][g] == 0 &&
      model_shared_used[i][g] < xon_level(g) && !desc_short(0);
endfunction

// -----------------------------------------------------------------------------
// Charges and returns
// -----------------------------------------------------------------------------

task automatic model_charge(input adm_req_t request, input rule_e rule,
                            input port_mask_t admitted);
  int n;
  int i;
  int g;
  n = int'(request.cells);
  i = int'(request.src);
  g = int'(request.pg);
  case (rule)
    RULE_MIN: begin
      model_min_used[i][g] += n;
      admits_min++;
    end
    RULE_HEADROOM: begin
      model_headroom_used[i][g] += n;
      admits_headroom++;
    end
    default: begin
      model_shared_used[i][g] += n;
      model_shared_total += n;
    end
  endcase
  for (int p = 0; p < Ports; p++) begin
    if (!admitted[p]) continue;
    model_queue[CLASSES*p+int'(request.tc)] += n;
    model_slice[p/2]++;
    model_port_descs[p]++;
  end
endtask

// Cells go back to headroom first, then shared use, then the minimum
task automatic model_return_group(input int i, input int g, input int cells);
  int take;
  take = (cells < model_headroom_used[i][g]) ? cells : model_headroom_used[i][g];
  model_headroom_used[i][g] -= take;
  cells -= take;
  take = (cells < model_shared_used[i][g]) ? cells : model_shared_used[i][g];
  model_shared_used[i][g] -= take;
  model_shared_total -= take;
  cells -= take;
  model_min_used[i][g] -= cells;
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

// A walker free returns one buffer cell and no queue cell
task automatic model_walker_free(input rd_req_t free_in);
  model_return_group(free_in.src, free_in.pg, 1);
endtask

task automatic model_return(input charge_ret_t ret);
  if (!ret.valid) return;
  model_return_group(ret.src, ret.pg, ret.buf_cells);
  for (int p = 0; p < Ports; p++) begin
    if (!ret.targets[p]) continue;
    model_queue[CLASSES*p+int'(ret.tc)] -= int'(ret.queue_cells);
    if (ret.desc) begin
      model_slice[p/2]--;
      model_port_descs[p]--;
    end
    if (model_queue[CLASSES*p+int'(ret.tc)] < 0 || model_slice[p/2] < 0) begin
      fail("testbench returned more than charged");
    end
  end
endtask

task automatic model_dequeue(input int p);
  model_slice[p/2]--;
  model_port_descs[p]--;
  if (model_slice[p/2] < 0 || model_port_descs[p] < 0)
    fail("testbench dequeued more descriptors than charged");
endtask
