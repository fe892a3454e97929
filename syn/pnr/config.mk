# One unit of Rizhao-SCC on ASAP7, for the stock flow. syn/pnr.mk sets the PNR_* variables.
export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_RUN)

export VERILOG_FILES = $(PNR_SOURCES)
export VERILOG_TOP_PARAMS = $(PNR_PARAMS)
export SDC_FILE = $(PNR_ROOT)/syn/pnr/constraint.sdc
export PNR_BUDGET = $(PNR_ROOT)/syn/budget.tcl
export PNR_BUDGET_UNIT
export PNR_PORTS = $(PNR_ROOT)/syn/pnr/ports.tcl
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = $(PNR_HIERARCHICAL)
export ABC_CLOCK_PERIOD_IN_PS = 2500

# Adders left to Yosys
export ADDER_MAP_FILE =

# RAMs over 4,096 bits as macros, from syn/pnr/rams.py
export PNR_RAM_DIR
export ADDITIONAL_LEFS = $(sort $(wildcard $(PNR_RAM_DIR)/*.lef))
export ADDITIONAL_LIBS = $(sort $(wildcard $(PNR_RAM_DIR)/*.lib))
export SYNTH_CANONICALIZE_TCL = $(PNR_ROOT)/syn/pnr/rams.tcl
export MACRO_PLACE_HALO = 2 2
# Arrays other than the RAM wrappers are registers, as in make synth. The
# largest are the WCB's lines (16x512) and the bank's response queue (8x528).
export SYNTH_MEMORY_MAX_BITS = 8192
export GDS_ALLOW_EMPTY = (fake|rz_ram_).*

# Synthesis at the slow corner, timing at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export DONT_BUFFER_PORTS = $(PNR_DONT_BUFFER_PORTS)
export IO_PLACER_H = $(PNR_PINS_H)
export IO_PLACER_V = $(PNR_PINS_V)
export CORE_UTILIZATION = $(PNR_UTILIZATION)
export PLACE_DENSITY = $(PNR_DENSITY)
export TNS_END_PERCENT = 100
export PNR_REPAIR_ITERATIONS
export PRE_CTS_TCL = $(PNR_ROOT)/syn/pnr/repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PNR_ROOT)/syn/pnr/repair.tcl
