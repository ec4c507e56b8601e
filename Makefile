# Waconia-TF build and test targets.

export WAC_ROOT := $(abspath .)
BUILD           ?= $(WAC_ROOT)/build
JOBS            ?= $(shell nproc)
export JOBS

# COMPILER CACHE
# Every Verilator build goes through one cache in the build folder, so that
# the unit rows of make mutants-ci reuse the objects of make test.
export OBJCACHE          := $(if $(shell command -v ccache),ccache)
export CCACHE_DIR        := $(BUILD)/ccache
export CCACHE_BASEDIR    := $(BUILD)
export CCACHE_NOHASHDIR  := 1
export CCACHE_MAXSIZE    := 4G
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime

RTL_F     := rtl/wac.f
MACROS_F  := rtl/wac_macros.f
TOP       := wac_top
RTL_SRCS  := $(wildcard rtl/*.sv rtl/*.svh rtl/macros/*.sv)

.PHONY: all lint lint-verilator lint-slang lint-format test test-units test-top tables elab \
        mutants mutants-ci synth synth-unit synth-shell pnr gate coverage formal formal-long clean

all: lint elab test

# LINT
lint: lint-verilator lint-slang lint-format

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) rtl/wac_lint.vlt -f $(RTL_F) -f $(MACROS_F)

# The testbench check waives multiple-always-assigns because the saturation
# cover test preloads a counter flop from the testbench.
lint-slang:
	slang --top $(TOP) -f $(RTL_F) -f $(MACROS_F) -DSYNTHESIS
	slang --top $(TOP) -f $(RTL_F) -f $(MACROS_F)
	slang --top wac_tb_top --timescale 1ns/100fs -f $(RTL_F) -f $(MACROS_F) -f dv/tb/tb.f \
	  -DWAC_CHECK_COUNTERS -Wno-multiple-always-assigns

lint-format:
	@status=0; for file in $(filter %.sv,$(RTL_SRCS)); do \
	  verible-verilog-format --verify $$file >/dev/null 2>&1 || { echo "not formatted: $$file"; status=1; }; \
	done; exit $$status

# TABLES
tables: $(BUILD)/tables/param.hex

$(BUILD)/tables/param.hex: tools/wac_tables.py tools/wac_geometry.py
	python3 tools/wac_tables.py --out $(BUILD)/tables
	python3 tools/wac_tables.py --out $(BUILD)/tables/sector_m1 --sector=-1
	python3 tools/wac_tables.py --out $(BUILD)/tables/sector_p1 --sector=1
	python3 tools/wac_tables.py --turn-on --turn-on-csv $(BUILD)/tables/turn_on.csv

# TESTS
test: tables test-units test-top

test-units:
	bash dv/unit/run_units.sh $(BUILD)/unit

test-top: tables
	bash dv/run_tests.sh $(BUILD)/tb

# ELABORATION
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

# MUTANTS
# CI runs the rows of every unit whose rows are all killed, proved or waived.
# Each testbench is built once for all of its rows, and the row is chosen
# when the test runs (see tools/mutants.py).
MUTANT_CI_UNITS ?= edge_former,event_timer,ingest,hit,bin_index,out_sched,dedupe,fit,seed,rz,select,config,rphi,ram,top

mutants:
	python3 tools/mutants.py run --table dv/mutants.tsv --build $(BUILD)/mutants --jobs $(JOBS)

# Rows left out of CI, as comma-separated ids (none at present)
MUTANT_CI_SKIP  ?=

mutants-ci:
	python3 tools/mutants.py run --table dv/mutants.tsv --build $(BUILD)/mutants-ci \
	  --units $(MUTANT_CI_UNITS) --skip "$(MUTANT_CI_SKIP)" --jobs $(JOBS)

# SYNTHESIS AND LAYOUT (outside CI)
synth:
	bash syn/run_flow.sh synth $(BUILD)/flow

# One unit alone, with the same configuration and constraints (UNIT=wac_fit),
# and its parameters as name and value pairs (PARAMS='Layer 2').
# The parameters go into the folder name, because the flow does not notice a
# change of parameters and would keep the netlist of the last run.
SYNTH_UNIT_WORK = $(BUILD)/flow_$(UNIT)$(subst $() ,,$(foreach word,$(PARAMS),_$(word)))

synth-unit:
	@test -n "$(UNIT)" || { echo "make synth-unit: UNIT must name a module" >&2; exit 1; }
	DESIGN_NAME=$(UNIT) VERILOG_TOP_PARAMS='$(PARAMS)' bash syn/run_flow.sh synth $(SYNTH_UNIT_WORK)

# The logic of a module outside its units or parts, with those black-boxed
# (make synth-shell UNIT=wac_rphi writes $(BUILD)/flow_wac_rphi_shell). The
# netlist keeps each black box's parameters, so that the gate wrappers can
# pick its part. The shell is flat, because the hierarchical flow stops on a
# black box that has no area, and it has no synthesized slack, because
# OpenROAD cannot read the black boxes' parameters.
# A black box has the ports of its default parameters, and the flow cut the
# neighbor edge formers' geometry down to the width of a home former. The
# eight formers are therefore synthesized into the top-level shell.
SYNTH_SHELL_wac_top       := wac_config wac_ingest wac_hit_store wac_seed_gen wac_rphi wac_rz \
                             wac_dedupe wac_fit wac_select wac_out_sched
SYNTH_SHELL_wac_hit_store := wac_hit_layer wac_hit_copy
SYNTH_SHELL_wac_rphi      := wac_rphi_stage

synth-shell:
	@test -n "$(SYNTH_SHELL_$(UNIT))" || { echo "make synth-shell: no SYNTH_SHELL_$(UNIT)" >&2; exit 1; }
	DESIGN_NAME=$(UNIT) SYNTH_BLACKBOXES='$(SYNTH_SHELL_$(UNIT))' SYNTH_HIERARCHICAL=0 \
	  bash syn/run_flow.sh netlist $(BUILD)/flow_$(UNIT)_shell

# Every unit is a flow run of its own in $(BUILD)/pnr_<unit>, with the same
# configuration and constraints, and the report reads them all at the end
# (make pnr PNR_UNITS=wac_select runs one).
PNR_UNITS ?= wac_select wac_out_sched wac_dedupe wac_edge_former wac_ingest wac_rz wac_fit \
             wac_seed_gen wac_hit_store wac_rphi wac_config wac_hit_sure wac_seed_held

# A unit past 40,000 cells is laid out as one representative sub-module
# (PNR_TOP_<unit>, with PNR_PARAMS_<unit> for its parameters). PNR_FLOW_<unit>
# holds flow variables of one unit's run, each with its reason.
# Without a margin the payload RAM's write pins missed hold at BC by 5.9 ps,
# because the macro models keep the same 50 ps write hold at both corners while
# the flops are faster at BC.
PNR_FLOW_wac_dedupe     := HOLD_SLACK_MARGIN=20
# Hold repair after clock-tree synthesis with the wider buffer allowance of
# syn/cts_repair.tcl, for the units whose inputs need more hold buffers than
# the resizer's default limit of 20 % of the instances.
PNR_CTS_REPAIR          := SKIP_CTS_REPAIR_TIMING=1 POST_CTS_TCL=$(CURDIR)/syn/cts_repair.tcl
# The former's inputs went to the same hold repair as the hit copy's in its
# earlier layouts, and the wider allowance costs nothing where it is not used.
PNR_FLOW_wac_edge_former := $(PNR_CTS_REPAIR)
# The ingest takes the wider hold allowance and 35 % utilization. In its last
# layout, hold repair in clock-tree synthesis stopped at the default limit
# after 8,608 buffers with 1,286 endpoints left, and global routing at 45 %
# ended with an overflow of 150 in a few hot spots of M2 to M7 (51,702 nets).
# That layout still held a 256-tag record that the ingest no longer has, so
# both settings may be more than it needs now. Without the record the routed
# ingest missed setup at WC by 6.0 ps on a path through the opener, so timing
# repair keeps a setup margin of 20 ps.
PNR_FLOW_wac_ingest     := $(PNR_CTS_REPAIR) CORE_UTILIZATION=35 SETUP_SLACK_MARGIN=20
PNR_TOP_wac_rz          := wac_rz_step
PNR_PARAMS_wac_rz       := Step 2
# The step's 2,720 pins need 261 um of edge at two tracks apart, and its cells
# alone give a 48 um square.
PNR_FLOW_wac_rz         := CORE_UTILIZATION= DIE_AREA='0 0 72 72' CORE_AREA='2 2 70 70'
PNR_TOP_wac_fit         := wac_fit_mac
PNR_TOP_wac_seed_gen    := wac_seed_cot
# At 45 % utilization the pair's test left 10,685 violations after the first
# pass of the detailed router, with 332 mm of wire in a 93 um core.
PNR_FLOW_wac_seed_gen   := CORE_UTILIZATION=25
PNR_TOP_wac_hit_store   := wac_hit_copy
# The copy's write port takes data straight to the macros, whose write pins
# need 50 ps of hold, and the 5 % minimum input delay counts from the ideal
# clock while the macros sit behind the clock tree.
PNR_FLOW_wac_hit_store  := $(PNR_CTS_REPAIR)
PNR_TOP_wac_rphi        := wac_rphi_stage
# On its earlier layout, hold repair of the stage's inputs after clock-tree
# synthesis hit the default limit after 6,446 buffers.
# The stage runs at two hypotheses, its size in the design. Its detailed
# router needed 16.5 GB with three threads, so it runs alone on the machine.
PNR_PARAMS_wac_rphi     := Layer 2 NumHyp 2
# With the hold bits of each road hit it carries now, global routing ended
# with an overflow of 174 at 45 % utilization and of 6,734 at 40 %, in hot
# spots while the layers were 31 % used, so it keeps less of each layer in
# reserve.
PNR_FLOW_wac_rphi       := $(PNR_CTS_REPAIR) PRE_GLOBAL_ROUTE_TCL=$(CURDIR)/syn/grt_relax.tcl
# The flop tables of both banks are one module without parameters, so the
# configuration unit runs as the fit-constant RAM of one bank and its six macros.
PNR_TOP_wac_config      := wac_ram_1rw
PNR_PARAMS_wac_config   := Depth 176 Width 192
# Six macros of 8.36 by 42 um with their 2 um halos need 74 um side by side,
# more than the 68 um core of 45 % utilization, so the core is set to 30 %.
PNR_FLOW_wac_config     := CORE_UTILIZATION=30
# The certain holds of the hit store and the held test of the neighbor seeds
# are laid out alone, because the representative parts of their units hold
# neither.

pnr:
	@status=0; $(foreach unit,$(PNR_UNITS),\
	  env $(PNR_FLOW_$(unit)) DESIGN_NAME=$(or $(PNR_TOP_$(unit)),$(unit)) \
	    VERILOG_TOP_PARAMS='$(PNR_PARAMS_$(unit))' \
	    bash syn/run_flow.sh finish $(BUILD)/pnr_$(unit) || status=1;) \
	python3 syn/pnr_report.py $(foreach unit,$(PNR_UNITS),$(BUILD)/pnr_$(unit)) || status=1; \
	exit $$status

# GATE-LEVEL SIMULATION (outside CI)
# The top-level test and the reset check from X, on the netlist of make synth,
# or unit by unit on the netlists of make synth-unit (GATE_UNITS="wac_select
# wac_rz", where a name with a slash is taken as the netlist's path).
GATE_NETLIST ?= $(BUILD)/flow/results/asap7/wac_top/base/1_2_yosys.v
GATE_UNITS   ?=
GATE_STEPS   ?= gate_top gate_reset_x
gate_netlist  = $(if $(findstring /,$(1)),$(1),$(BUILD)/flow_$(1)/results/asap7/$(1)/base/1_2_yosys.v)

# The neighbor and disk edge formers need netlists of their own, written by
# DESIGN_NAME=wac_edge_former VERILOG_TOP_PARAMS='Source wac_pkg::SrcLeft'
# bash syn/run_flow.sh synth $(BUILD)/flow_wac_edge_former_left (and SrcRight),
# and the same with 'Disk 1' added for the three disk formers, in
# flow_wac_edge_former_disk_home, _disk_left and _disk_right.
gate_edge_former = $(BUILD)/flow_wac_edge_former_$(1)/results/asap7/wac_edge_former/base/1_2_yosys.v
export GATE_EDGE_LEFT       ?= $(call gate_edge_former,left)
export GATE_EDGE_RIGHT      ?= $(call gate_edge_former,right)
export GATE_EDGE_DISK_HOME  ?= $(call gate_edge_former,disk_home)
export GATE_EDGE_DISK_LEFT  ?= $(call gate_edge_former,disk_left)
export GATE_EDGE_DISK_RIGHT ?= $(call gate_edge_former,disk_right)

# A unit too large to synthesize alone runs as its own RTL around netlists of
# its sub-modules, one for each parameter set of their instances. The part
# wac_hit_copy:NumReads_4_BufDepth_10_DiskRuns_0 is written by make synth-unit
# UNIT=wac_hit_copy PARAMS='NumReads 4 BufDepth 10 DiskRuns 0', and
# dv/gate/wac_gate_hit_copy.sv gives each instance the netlist of its
# parameters. Store 0 holds the barrel run alone, and stores 1 to 5 add the
# disk runs in deeper buffers.
GATE_COPIES              := NumReads_8_BufDepth_10_DiskRuns_0 NumReads_8_BufDepth_21_DiskRuns_1 \
                            NumReads_4_BufDepth_10_DiskRuns_0 NumReads_4_BufDepth_21_DiskRuns_1
GATE_PARTS_wac_hit_store := $(foreach copy,$(GATE_COPIES),wac_hit_copy:$(copy)) \
                            $(foreach layer,0 1 2 3 4 5,wac_hit_layer:Layer_$(layer))
GATE_PARTS_wac_rphi      := $(foreach layer,0 1 2 3 4 5,wac_rphi_stage:Layer_$(layer)_NumHyp_2)
# The whole design is its top-level shell, the other units and the shells and
# parts of the two large units (make gate GATE_UNITS=wac_top).
GATE_PARTS_wac_top       := wac_top:shell $(filter-out wac_hit_store wac_rphi,$(SYNTH_SHELL_wac_top)) \
                            wac_hit_store:shell $(GATE_PARTS_wac_hit_store) \
                            wac_rphi:shell $(GATE_PARTS_wac_rphi)
comma        := ,
gate_part     = $(BUILD)/flow_$(subst :,_,$(1))/results/asap7/$(firstword $(subst :, ,$(1)))/base/1_2_yosys.v
gate_parts    = $(1)=$(subst $() ,$(comma),$(foreach part,$(GATE_PARTS_$(1)),$(call gate_part,$(part))))
gate_unit     = $(if $(GATE_PARTS_$(1)),$(call gate_parts,$(1)),$(call gate_netlist,$(1)))

gate:
	bash dv/gate/run_gate.sh $(BUILD)/gate "$(GATE_STEPS)" \
	  $(or $(foreach unit,$(GATE_UNITS),$(call gate_unit,$(unit))),$(GATE_NETLIST))

# COVERAGE
# Merges the coverage files that make test left, and runs make test first
# when one is missing or older than rtl/.
coverage:
	@python3 dv/coverage/wac_coverage.py --fresh $(BUILD) || $(MAKE) test
	python3 dv/coverage/wac_coverage.py $(BUILD)

# FORMAL
# Every proof in dv/formal must end in PASS, one line per proof.
formal:
	bash dv/formal/run.sh $(BUILD)/formal

# Proofs that take too long for CI (outside CI).
formal-long:
	FORMAL_DIR=dv/formal/long bash dv/formal/run.sh $(BUILD)/formal-long

clean:
	rm -rf $(BUILD)
