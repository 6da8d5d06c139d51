# arbor-dwt timing constraints: one clock for APB and datapath, 400 MHz.
# Port delays model same-clock neighbours on the SoC (times in ps, loads in fF).

set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]
# Margin for the SoC clock's jitter and on-chip variation beyond the corners.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Every input is driven by an ordinary flop or buffer of the neighbour, every
# output loads a flop's D pin and a short route.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3 [all_outputs]

# Each port delay has two figures. -max is the latest change, for setup and
# recovery; -min the earliest, for hold and removal. The minimum figures are
# the fast corner's (FF Liberty files, 0.77 V, 25 C, RVT), timed with
# OpenSTA on the flops the flow maps (DFFHQNx1 to x3, DFFHQx4, DFFASRHQNx1)
# at the Liberty tables' sharpest edges (5 ps), each flop driving a buffer
# pin over 2 um of route.
#
# An input changes first when a neighbour's flop launches: its clock latency
# is not known, so it is taken as zero, the earliest for hold; its fastest
# clock-to-Q is 32.6 ps (DFFHQNx1, CLK to QN falling); the shortest route,
# between abutting cells, adds under 0.1 ps, taken as zero. 32 ps, rounded
# down. The timer adds only the load-dependent part of the driving cell's
# delay, so the figure is the change at the neighbour's output pin.
set input_min_delay 32
# The reset is released by the last flop of the SoC's reset synchroniser,
# which resets asynchronously (DFFASRHQNx1): its fastest clock-to-Q is
# 36.9 ps (CLK to QN falling), latency and route zero as above; 36 ps,
# rounded down. The release is timed by the removal checks of the reset pins.
set reset_min_delay 36
# An output must not change before the receiving flop's hold time after the
# receiver's clock edge. The hold time of a DFFHQNx1 or DFFASRHQNx1 D pin is
# at most 12.7 ps for data and clock edges of 5 to 40 ps: 13 ps, rounded up.
# The receiver's clock latency is the SoC's budget for a same-clock
# neighbour, 270 ps, the latest flop of a trial clock tree of this block.
# The routed layout's tree reaches its clock pins 140 to 174 ps after clk at
# the fast corner (238 to 283 ps at the slow one), so at the fast corner the
# figure stands for a receiver clocked up to about 96 ps later than any flop
# here, on the safe side for hold. With the inputs' zero, each check takes
# the end of that window worst for it: a neighbour clocked no earlier than
# the edge at clk and no later than the budget. A negative minimum output
# delay is a requirement after the edge.
set receiver_clock_latency 270
set receiver_hold 13
set output_min_delay [expr {-($receiver_clock_latency + $receiver_hold)}]

# APB bridge: PSEL, PENABLE, PWRITE, PADDR, PWDATA and PSTRB leave the
# bridge's flops and cross the bus fabric's decode and routing, 40 % of the cycle.
set apb_inputs [get_ports {apb_psel apb_penable apb_pwrite apb_paddr* apb_pwdata* apb_pstrb*}]
set_input_delay -max 1000 -clock clk $apb_inputs
set_input_delay -min $input_min_delay -clock clk $apb_inputs
# The bridge registers PRDATA and PSLVERR after its own response mux. PREADY
# is a constant (zero wait states), so its delay times no path.
set apb_outputs [get_ports {apb_prdata* apb_pready apb_pslverr}]
set_output_delay -max 1000 -clock clk $apb_outputs
set_output_delay -min $output_min_delay -clock clk $apb_outputs

# Camera-side source (the line-to-tile buffer): flop outputs over a short route.
set pix_inputs [get_ports {pix_valid pix_data* pix_last}]
set_input_delay -max 750 -clock clk $pix_inputs
set_input_delay -min $input_min_delay -clock clk $pix_inputs
# The source qualifies its next word with pix_ready before its own flops.
set_output_delay -max 1000 -clock clk [get_ports pix_ready]
set_output_delay -min $output_min_delay -clock clk [get_ports pix_ready]

# DMA sink: coef_ready comes from its FIFO-full logic, 40 % of the cycle.
set_input_delay -max 1000 -clock clk [get_ports coef_ready]
set_input_delay -min $input_min_delay -clock clk [get_ports coef_ready]
# The DMA captures the beat into its FIFO after its write-enable logic.
set coef_outputs [get_ports {coef_valid coef_data* coef_lanes* coef_level* coef_band* coef_row* coef_col* coef_last coef_abort}]
set_output_delay -max 1000 -clock clk $coef_outputs
set_output_delay -min $output_min_delay -clock clk $coef_outputs

# The interrupt controller registers irq in a flop of the same clock.
set_output_delay -max 750 -clock clk [get_ports irq]
set_output_delay -min $output_min_delay -clock clk [get_ports irq]

# Reset: asserted asynchronously, released by the SoC's reset synchroniser on
# this clock, so its release is timed as an ordinary input.
set_input_delay -max 750 -clock clk [get_ports rst_n]
set_input_delay -min $reset_min_delay -clock clk [get_ports rst_n]
