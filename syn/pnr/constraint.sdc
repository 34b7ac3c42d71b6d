# =============================================================================
# constraint.sdc : 533 MHz clock and port budgets for every unit
# =============================================================================

set clock_period 1876

# Every port is budgeted so that the sender's output delay and the receiver's
# input delay add up to one period. A unit input is taken at a quarter of the
# cycle, so a sender output must arrive by then and gets the rest of the
# period. An input may change 50 ps after the edge at the earliest, so every
# output holds for 50 ps, which the minimum output delay of -50 ps makes each
# sender show.
set input_max  [expr {0.25 * $clock_period}]
set input_min  50
set output_max [expr {$clock_period - $input_max}]
set output_min -50

# Chip outputs are due at half the cycle
set chip_output_max 938
set chip_outputs {s_axis_tready m_axis_* xoff_tx s_axil_* irq}

# The top-level reset tree from the synchronizer to a unit port must arrive by
# the same quarter cycle. It is timed as recovery and removal from clock tree
# synthesis on.
set reset_max $input_max

# Ports whose sender is logic deeper than a few gates move the arrival later
# and share the cycle between sender and receiver. The read grant passes the
# bank picks of five urgent levels and the port precedence, so it arrives at
# 1,100 ps, while the walker grant keeps 1,020 ps. The descriptor limits leave
# admission_main straight from flops and arrive earlier, to give the counters'
# limit compare the time that it needs before port_open. The slice's outputs
# get 13 to 18 ps over their arrivals after global routing. stream_ack is one
# gate and two buffers from stream_head, which arrives at 469 ps. The queue
# counters' read ready leaves a flop and arrives early. The register
# interface's read start and queue follow the AXI read handshake and get about
# 20 ps over their routed arrivals.
# Each row is the unit, the port, its direction and its maximum delay.
#
# Unit                    Port                     Dir     Max delay (ps)
set split_budgets {
  dtm_read_sched          rd_gnt                   output    776
  dtm_read_sched          wk_gnt                   output    856
  dtm_egress              rd_gnt                   input    1100
  dtm_link_memory         wk_gnt                   input    1020
  dtm_link_memory         walk_ready               output    876
  dtm_link_memory         rel_ready                output    876
  dtm_ingress_main        walk_ready               input    1000
  dtm_mc_refcount         rel_ready                input    1000
  dtm_link_memory         rel_free_valid           output   1076
  dtm_distributor         rel_free_valid           input     800
  dtm_admission_counters  rel_free_valid           input     800
  dtm_admission_counters  slice_open               output    938
  dtm_admission_counters  port_open                output    938
  dtm_admission_main      counters_slice_open      input     938
  dtm_admission_main      counters_port_open       input     938
  dtm_admission_main      counters_*desc_limit     output   1576
  dtm_admission_counters  *desc_limit              input     300
  dtm_qm_slice_main       lane*_alloc_taken        output   1081
  dtm_qm_slice_lanes      alloc_taken              input     795
  dtm_qm_slice_lanes      alloc_valid              output    726
  dtm_qm_slice_lanes      alloc_idx                output    726
  dtm_qm_slice_main       lane*_alloc_valid        input    1150
  dtm_qm_slice_main       lane*_alloc_idx          input    1150
  dtm_qm_slice_main       lane*_desc_wr_en         output   1111
  dtm_qm_slice_lanes      desc_wr_en               input     765
  dtm_qm_slice_main       lane*_link_wr_en         output   1106
  dtm_qm_slice_lanes      link_wr_en               input     770
  dtm_qm_slice_main       lane*_link_wr_idx        output   1286
  dtm_qm_slice_lanes      link_wr_idx              input     590
  dtm_qm_slice_main       stream_ack               output   1291
  dtm_replicator          stream_ack               input     585
  dtm_control_queues      stream_ack               input     585
  dtm_qm_slice_main       q_backlog                output   1376
  dtm_egress_sched        q_backlog                input     500
  dtm_ingress_intake      cells_*                  output   1201
  dtm_ingress_main        intake_*                 input     675
  dtm_ingress_main        intake_*                 output    626
  dtm_ingress_intake      cells_*                  input    1250
  dtm_control_queues      rd_ready                 output   1576
  dtm_control_main        queue_counters_rd_ready  input     300
  dtm_control_main        queue_counters_rd_start  output   1301
  dtm_control_queues      rd_start                 input     575
  dtm_control_main        queue_counters_rd_queue  output   1381
  dtm_control_queues      rd_queue                 input     495
}

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

create_clock -name clk -period $clock_period [get_ports clk]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
# Port delays are measured from the clock at one flop of the unit. The flops of
# the neighbouring units hang off the same clock tree, so after clock tree
# synthesis their launch and capture move with its insertion delay. Delays
# taken from the clock port would leave every input a hold violation the size
# of that delay.

set data_inputs [all_inputs -no_clocks]
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]

proc port_budget {direction ports max min} {
  set_${direction}_delay -max $max -clock clk -reference_pin $::reference $ports
  set_${direction}_delay -min $min -clock clk -reference_pin $::reference $ports
}

port_budget input $data_inputs $input_max $input_min
port_budget input [get_ports -quiet rst_n] $reset_max $input_min
port_budget output [all_outputs] $output_max $output_min
foreach pattern $chip_outputs {
  set ports [get_ports -quiet -filter "direction == output" $pattern]
  if {[llength $ports] > 0} {
    port_budget output $ports $chip_output_max $output_min
  }
}

# Split budgets of this unit
set unit $::env(DESIGN_NICKNAME)
foreach {name pattern direction max} $split_budgets {
  if {$name ne $unit} {
    continue
  }
  set ports [get_ports -quiet -filter "direction == $direction" $pattern]
  if {[llength $ports] == 0} {
    error "constraint.sdc: no $direction $pattern in $unit"
  }
  set min [expr {$direction eq "input" ? $input_min : $output_min}]
  port_budget $direction $ports $max $min
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------
# The asynchronous reset reaches every flop on one unbuffered net until the
# placer's repair step builds its tree, so its recovery and removal checks are
# meaningless before placement. They are released again before clock tree
# synthesis, and only data pins are timed until then.

set_false_path -from [get_ports rst_n]
