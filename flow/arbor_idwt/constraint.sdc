# arbor_idwt timing constraints: one clock for APB and datapath, 400 MHz.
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

# APB bridge: PSEL, PENABLE, PWRITE, PADDR, PWDATA and PSTRB leave the
# bridge's flops and cross the bus fabric's decode and routing, 40 % of the cycle.
set_input_delay 1000 -clock clk [get_ports {apb_psel apb_penable apb_pwrite apb_paddr* apb_pwdata* apb_pstrb*}]
# The bridge registers PRDATA and PSLVERR after its own response mux. PREADY
# is a constant (zero wait states), so its delay times no path.
set_output_delay 1000 -clock clk [get_ports {apb_prdata* apb_pready apb_pslverr}]

# Coefficient source: arbor-dwt's coefficient port or a DMA read channel,
# both driving the beat from their output flops over a short route.
set_input_delay 750 -clock clk [get_ports {coef_valid coef_data* coef_lanes* coef_level* coef_band* coef_row* coef_col* coef_last coef_abort}]
# The source qualifies its next beat with coef_ready before its own flops.
set_output_delay 1000 -clock clk [get_ports coef_ready]

# Pixel sink (a DMA write channel): pix_ready comes from its FIFO-full logic,
# 40 % of the cycle.
set_input_delay 1000 -clock clk [get_ports pix_ready]
# The sink captures the pixel into its FIFO after its write-enable logic.
set_output_delay 1000 -clock clk [get_ports {pix_valid pix_data* pix_last pix_abort}]

# The interrupt controller registers irq in a flop of the same clock.
set_output_delay 750 -clock clk [get_ports irq]

# Reset: asserted asynchronously, released by the SoC's reset synchroniser on
# this clock, so its release is timed as an ordinary input.
set_input_delay 750 -clock clk [get_ports rst_n]
