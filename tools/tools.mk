# Team tools, reached from the Makefile only through these variables.

# simulator: one run compiles and simulates; fields in braces are filled per test
SIM := poppy
# one thread per run, because make runs one test per core and more threads only add CPU time
SIM_TEMPLATE := $(SIM) sim --threads 1 --timescale 1ns/1ps -I {incdir} -f {files} --top {top} --seed {seed} {random_init}
# random start state of the design under test, in two states
SIM_RANDOM_INIT := --two-state=random:{seed}
SIM_RANDOM_MODULE := --two-state-module {module}
# files whose modules are never tops
SIM_LIBRARY_FILE := -v {file}
# lines of the log that mark a failed check, an assertion or a fatal stop
SIM_ERROR_RE := ^(ERROR|FATAL)\b|^%?[Ee]rror\b
# lines of the log that mark a design that did not compile
SIM_BUILD_ERROR_RE := ^\S+:[0-9]+: error:

# synthesis, reading the design for latches, loops and bad drivers
SYNTH := gatesyn
ELAB := $(ROOT)/tools/elab.sh

# synthesis and timing of one top at the slow corner, then the summary of all tops
SYNTH_RUN := $(ROOT)/tools/synth.sh
SYNTH_SUMMARY := $(ROOT)/tools/synth_summary.py

export SIM_TEMPLATE SIM_RANDOM_INIT SIM_RANDOM_MODULE SIM_LIBRARY_FILE SIM_ERROR_RE SIM_BUILD_ERROR_RE SYNTH

# simulation of a synthesized netlist with the kit's cell models, from unknown values or a seed
NETLIST_RUN := $(ROOT)/tools/netlist.sh

# layout of one run of the list on laypnr, from a netlist with the stages kept, then its
# equivalence check against the RTL; the routed netlist uses the slow-corner cells
PNR_RUN := $(ROOT)/tools/pnr.sh
EQ_LIBS = $(SYN_SLOW_LIBS)
export EQ_LIBS
