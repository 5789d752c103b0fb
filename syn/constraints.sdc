# ============================================================================
# constraints.sdc : clock and port timing for gk_slc
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]

# ----------------------------------------------------------------------------
# Port delays (ps)
# ----------------------------------------------------------------------------
# Every port meets a register in the fabric, the memory controllers or the
# APB bridge. The far side is given 900 ps for its clock-to-Q and wiring,
# so 2100 ps of the cycle is left inside the block. The minimum input delay
# is the clock-to-Q of a fast-corner flop with no wire after it, and the
# minimum output delay stands for a 20 ps hold time at the receiving flop.
set input_delay_max   900
set input_delay_min    40
set output_delay_max  900
set output_delay_min  -20
set registered_delay  300

# A unit laid out alone takes the same delays on its ports. Each path
# between two units is then checked in two halves of 2100 ps, which holds
# at the top only where one side of the boundary is a register. Where the
# other side is known to be a register, the port takes the registered
# delay below instead.
#
# rst_n is synchronous, so it is timed as one more data input.
set data_inputs [all_inputs -no_clocks]

# Every port delay is referenced to the clock arrival at one register
# clock pin of the unit (the first in name order) instead of the ideal
# clock edge. This assumes that the launching register of every input and
# the capturing register of every output sit on the same balanced clock
# tree as the unit, so their clock arrives within the tree's skew of this
# unit's registers. Top-level timing must confirm it. Taken from the ideal
# edge, the 40 ps input hold falls about 300 ps inside the insertion delay
# of the unit's tree, and the resizer would have to delay every input bit
# by that much. Before clock tree synthesis the reference arrival is the
# ideal edge.
#
# OpenSTA keeps one reference per port and clock, so the maximum delays
# take the same reference. Their values are unchanged. Against the ideal
# edge an input path loses the insertion delay and an output path gains
# it, and the sum of the two halves of a boundary path is unchanged.
set reference_pin  {}
set reference_name {}
foreach pin [all_registers -edge_triggered -clock_pins] {
    set name [get_full_name $pin]
    if {$reference_pin eq {} || [string compare $name $reference_name] < 0} {
        set reference_pin  $pin
        set reference_name $name
    }
}
if {$reference_pin eq {}} {
    error "constraints.sdc: no register clock pin to reference the port delays to"
}

set_input_delay  -clock clk -max $input_delay_max  -reference_pin $reference_pin $data_inputs
set_input_delay  -clock clk -min $input_delay_min  -reference_pin $reference_pin $data_inputs
set_output_delay -clock clk -max $output_delay_max -reference_pin $reference_pin [all_outputs]
set_output_delay -clock clk -min $output_delay_min -reference_pin $reference_pin [all_outputs]

# ----------------------------------------------------------------------------
# Registered ports of a unit laid out alone
# ----------------------------------------------------------------------------
# syn/pnr_check.sh lists the port bits of each unit that meet a register
# elsewhere in the block with no logic between: an input driven by a flop
# or a clocked RAM read, or an output that loads only flop, RAM write and
# macro input pins. Such a port needs only the register's clock-to-Q or
# setup time and a wire beyond the unit, so its maximum delay is 300 ps.
# syn/pnr.sh names the list in GK_PORT_BUDGET, and the whole block and
# the gate-level netlists are synthesized without one.
if {[info exists ::env(GK_PORT_BUDGET)] && $::env(GK_PORT_BUDGET) ne {}} {
    source $::env(GK_PORT_BUDGET)
    set registered_inputs  [get_ports -quiet $gk_registered_inputs]
    set registered_outputs [get_ports -quiet $gk_registered_outputs]
    if {[llength $registered_inputs] > 0} {
        set_input_delay -clock clk -max $registered_delay -reference_pin $reference_pin \
            $registered_inputs
    }
    if {[llength $registered_outputs] > 0} {
        set_output_delay -clock clk -max $registered_delay -reference_pin $reference_pin \
            $registered_outputs
    }
}

# ----------------------------------------------------------------------------
# Port drive and load
# ----------------------------------------------------------------------------
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 [all_outputs]
