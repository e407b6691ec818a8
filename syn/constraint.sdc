# Timing constraints for mtoe_top and each unit, ASAP7 units (ps)

set clk_period 3000

create_clock -name clk -period $clk_period [get_ports clk]

# Engine ports
# These are the ports of mtoe_top. A unit port of the same name is connected
# to it, since the units are connected by name, and every other unit port is
# an internal net between two units.
set engine_ports {
  clk rst
  s_mac_rx_tdata s_mac_rx_tkeep s_mac_rx_tvalid s_mac_rx_tready
  s_mac_rx_tlast s_mac_rx_tuser
  m_mac_tx_tdata m_mac_tx_tkeep m_mac_tx_tvalid m_mac_tx_tready
  m_mac_tx_tlast m_mac_tx_tuser
  s_start_valid s_start_ready s_start_session s_start_type
  s_order_tdata s_order_tkeep s_order_tvalid s_order_tready s_order_tlast
  s_late_valid s_late_beat s_late_mask s_late_data
  order_commit order_abort
  m_result_valid m_result_session m_result_code m_result_seq
  order_ready
  m_strat_tdata m_strat_tkeep m_strat_tvalid m_strat_tlast m_strat_tdest
  m_strat_tuser
  s_axil_awaddr s_axil_awvalid s_axil_awready s_axil_wdata s_axil_wstrb
  s_axil_wvalid s_axil_wready s_axil_bresp s_axil_bvalid s_axil_bready
  s_axil_araddr s_axil_arvalid s_axil_arready s_axil_rdata s_axil_rresp
  s_axil_rvalid s_axil_rready
  m_exc_tdata m_exc_tvalid m_exc_tready
}

proc port_base {port} {
  regsub {\[.*$} [get_name $port] {} base
  return $base
}

proc split_ports {ports} {
  set engine {}
  set internal {}
  foreach port $ports {
    if {[port_base $port] in $::engine_ports} {
      lappend engine $port
    } else {
      lappend internal $port
    }
  }
  return [list $engine $internal]
}

lassign [split_ports [all_inputs -no_clocks]] engine_inputs internal_inputs
lassign [split_ports [all_outputs]] engine_outputs internal_outputs

# Engine IO budget
# The MAC, strategy and host logic outside the block is assumed to launch and
# capture on flops of its own, so 20% of the period covers its clock-to-out
# or setup and the wire to our pins. The minimum delay is zero, so hold is
# checked against an input that changes right after the edge.
set io_max [expr {$clk_period * 0.2}]
set io_min 0

if {[llength $engine_inputs]} {
  set_input_delay -clock clk -max $io_max $engine_inputs
  set_input_delay -clock clk -min $io_min $engine_inputs
}
if {[llength $engine_outputs]} {
  set_output_delay -clock clk -max $io_max $engine_outputs
  set_output_delay -clock clk -min $io_min $engine_outputs
}

# Internal net budgets
# A net between two units is given one arrival time. The driving unit sees
# an output delay of the period less that arrival and the receiving unit an
# input delay of it, so the two ends add up to one period. Unit outputs that
# come from a flop arrive by 400 ps in the engine netlist before placement,
# and the logic behind an input takes up to 1,100 ps, so 900 ps leaves both
# ends some margin for placement and wires.
set net_arrival 900

# Chain budgets
# A path that runs from one unit through another into a third (the start
# cycle from s_start_type through mtoe_tx_spec and mtoe_tx_frame into the
# template RAM address, for example) has nothing left in the middle unit
# under the default split, and an output with logic after its flop needs
# more than the driver's default share. Each such net gets its own arrival,
# taken from the make synth netlist at WC. The worst path through the net is
# found and its slack is shared equally between the units it passes, and
# ord_req and fs_valid were then moved by 20 ps so that the mtoe_tx_arb
# path between them keeps a share too. fs_cut, fs_kind, fs_session and
# frame_busy were then moved by 150 ps, because the arbiter's second
# retransmission slot lengthened its part of the frame start while
# mtoe_conn_mgr had slack left on frame_busy. prm_valid reaches three of its
# receivers as prm_valid && prm_ready, so it gets the arrival of prm_ready
# plus 50 ps for the gate in mtoe_top.
#
# Net               Arrival Driver  Receivers
set net_budgets {
  cmd_done          2180  conn_mgr   regs
  cmd_ready         1860  conn_mgr   regs
  cmd_refuse        2290  conn_mgr   regs
  rb_pages          1770  conn_mgr   regs
  rb_valid          2190  conn_mgr   regs
  rst_unbuilt       1580  conn_mgr   tx_tmpl
  synack_ready       410  conn_mgr   {tx_arb tx_frame}
  tmpl_building      580  conn_mgr   tx_arb
  tmpl_ready         420  conn_mgr   {tx_spec tx_arb}
  prm_session       1150  regs       {rx_lookup rx_tcp tx_spec tx_tmpl}
  prm_valid         2200  regs       {tx_tmpl rx_lookup rx_tcp tx_spec}
  stat_rd_en        1720  regs       stats
  buf_pages_used    1340  rtx_buf    {conn_mgr tx_spec}
  buf_rsv_ready      510  rtx_buf    tx_spec
  rr_req_ready      1870  rtx_buf    tx_arb
  sev_valid          730  rx_deliver rx_tcp
  st_deliver_valid  1810  rx_deliver stats
  lk_req_local_ip   1850  rx_parse   rx_lookup
  lk_req_local_port 1870  rx_parse   rx_lookup
  lk_req_peer_ip    1890  rx_parse   rx_lookup
  lk_req_peer_port  1860  rx_parse   rx_lookup
  lk_req_valid      1810  rx_parse   rx_lookup
  ctl_kind           490  rx_tcp     tx_arb
  ctl_seq           1760  rx_tcp     tx_arb
  ctl_session        530  rx_tcp     tx_arb
  ctl_valid          480  rx_tcp     tx_arb
  hev_ready         1410  rx_tcp     conn_mgr
  rtx_kind           410  rx_tcp     tx_arb
  rtx_session        420  rx_tcp     tx_arb
  rtx_valid          400  rx_tcp     tx_arb
  sev_ready         1830  rx_tcp     rx_deliver
  tcp_snd_lim        620  rx_tcp     tx_spec
  tcp_snd_una        350  rx_tcp     {rtx_buf tx_arb tx_frame}
  tcp_state          370  rx_tcp     {conn_mgr rx_lookup rx_deliver tx_spec tx_arb}
  tev_ready         1730  rx_tcp     timers
  stat_rd_data      1820  stats      regs
  arb_hold           650  tx_arb     tx_spec
  fs_cut            1590  tx_arb     tx_frame
  fs_cuttable       2060  tx_arb     tx_frame
  fs_flags          2070  tx_arb     tx_frame
  fs_kind           1620  tx_arb     tx_frame
  fs_len            2020  tx_arb     tx_frame
  fs_rr_release     1980  tx_arb     tx_frame
  fs_seq            2090  tx_arb     tx_frame
  fs_session        1710  tx_arb     tx_frame
  fs_slot           1700  tx_arb     tx_frame
  fs_sum            2060  tx_arb     tx_frame
  fs_valid          1730  tx_arb     tx_frame
  rst_owed          1180  tx_arb     conn_mgr
  txs_kind          1820  tx_arb     {stats timers}
  txs_session       2030  tx_arb     timers
  txs_valid         1780  tx_arb     {stats timers}
  frame_busy        2350  tx_frame   conn_mgr
  frame_snd_nxt     1070  tx_frame   {rx_tcp timers tx_spec}
  fs_end_cut         910  tx_frame   tx_arb
  fs_end_session    1240  tx_frame   tx_arb
  fs_end_valid      1310  tx_frame   tx_arb
  fs_ready          2260  tx_frame   tx_arb
  ord_ack           1060  tx_frame   tx_spec
  ord_csum_req      1200  tx_frame   tx_spec
  ord_rd_beat       1680  tx_frame   tx_spec
  ord_rd_en         2400  tx_frame   tx_spec
  rr_data_ready     2520  tx_frame   rtx_buf
  tr_en             2390  tx_frame   tx_tmpl
  tr_session        2490  tx_frame   tx_tmpl
  tr_slot           2340  tx_frame   tx_tmpl
  tr_word           2440  tx_frame   tx_tmpl
  cmt_ack           2030  tx_spec    timers
  cmt_valid         1700  tx_spec    {timers rtx_buf tx_frame}
  ord_csum_go       1850  tx_spec    tx_frame
  ord_csum_poison   1790  tx_spec    tx_frame
  ord_len           2170  tx_spec    tx_frame
  ord_req           1530  tx_spec    {tx_arb tx_frame}
  ord_session       1620  tx_spec    tx_frame
  ord_type          1800  tx_spec    tx_frame
  prm_ready         2150  tx_tmpl    regs
}

proc net_arrival {port} {
  set base [port_base $port]
  foreach {net arrival driver receivers} $::net_budgets {
    if {$net eq $base} {
      return $arrival
    }
  }
  return $::net_arrival
}

# Hold across a boundary
# An internal input can change no earlier than the fastest clock-to-Q of the
# library's flops at BC (32 ps for DFFHQNx1 at its lightest load and fastest
# clock). Each receiver assumes 30 ps, and each driver must in turn hold its
# outputs for 30 ps after the edge, which is a minimum output delay of -30 ps.
set hold_arrival 30

foreach port $internal_inputs {
  set_input_delay -clock clk -max [net_arrival $port] $port
  set_input_delay -clock clk -min $hold_arrival $port
}
foreach port $internal_outputs {
  set_output_delay -clock clk -max [expr {$clk_period - [net_arrival $port]}] $port
  set_output_delay -clock clk -min [expr {-$hold_arrival}] $port
}

# Boundary drive and load
# An internal input is driven as if by a BUFx2, and an internal output
# carries four gate inputs of about 0.5 fF each.
if {[llength $internal_inputs]} {
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $internal_inputs
}
if {[llength $internal_outputs]} {
  set_load 2.0 $internal_outputs
}
