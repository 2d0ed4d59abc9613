# Synthesis settings for IHP SG13G2 at the slow corner (1.08 V, 125 C)

IHP_REF = $(PDK_ROOT)/ihp-sg13g2/libs.ref
SRAM = RM_IHPSG13_2P_64x32_c2

SYN_STDCELL_LIB = $(IHP_REF)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
SYN_MACRO_LIBS = $(IHP_REF)/sg13g2_sram/lib/$(SRAM)_slow_1p08V_125C.lib
SYN_TECH_LEF = $(IHP_REF)/sg13g2_stdcell/lef/sg13g2_tech.lef
SYN_LEFS = $(IHP_REF)/sg13g2_stdcell/lef/sg13g2_stdcell.lef $(IHP_REF)/sg13g2_sram/lef/$(SRAM).lef
SYN_SDC = syn/elb_tiadc.sdc
SYN_CLOCKS = adc_clk sys_clk
SYN_RESETS = adc_rst_n sys_rst_n
SYN_THREADS ?= 2

# Both corners of the layout, for timing the synthesized netlist before layout
TIMING_SLOW_LIBS = $(SYN_STDCELL_LIB) $(SYN_MACRO_LIBS)
TIMING_FAST_LIBS = $(IHP_REF)/sg13g2_stdcell/lib/sg13g2_stdcell_fast_1p32V_m40C.lib \
  $(IHP_REF)/sg13g2_sram/lib/$(SRAM)_fast_1p32V_m55C.lib

# The gate-level bench reads the store's write port and the monitor's gate and events, as the RTL
# bench does, so its netlist is built with these nets kept by name. The netlist of make synth is
# built without, because kept nets get no buffers and the store's write port reaches every copy.
GLS_KEEP_NETS = u_tiadc.u_store.write_valid u_tiadc.u_store.write_index* u_tiadc.u_store.write_data* \
  u_tiadc.u_store.write_source* u_tiadc.u_health_mon.mon_lms_gate u_tiadc.u_health_mon.mon_events*

# The kit's standard-cell simulation models, for gate-level simulation
GLS_CELL_MODELS = $(IHP_REF)/sg13g2_stdcell/verilog/sg13g2_udp.v $(IHP_REF)/sg13g2_stdcell/verilog/sg13g2_stdcell.v
