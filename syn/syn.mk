# synthesis and layout on the OpenROAD flow, outside CI

UNIT ?= brg_top
PARAMS ?=
NUM_CORES ?= $(shell nproc)
SYNTH_TIMEOUT ?= $(if $(filter brg_top,$(UNIT)),7200,3600)
PNR_TIMEOUT ?= 21600
PNR_CELL_LIMIT ?= 40000

SYN_BUILD_DIR := $(or $(BUILD_DIR),build)/syn
SYN_EMPTY :=
SYN_SPACE := $(SYN_EMPTY) $(SYN_EMPTY)
# parameters as name and value pairs, written either NAME VALUE or NAME=VALUE
SYN_PARAMS := $(strip $(subst =, ,$(PARAMS)))
SYN_RUN := $(UNIT)$(if $(SYN_PARAMS),_$(subst $(SYN_SPACE),_,$(SYN_PARAMS)))
SYN_WORK := $(abspath $(SYN_BUILD_DIR)/$(SYN_RUN))
SYN_STAGE_DIR = $(SYN_WORK)/$(1)/asap7/$(UNIT)/base

# The flow runs from its own folder, so every path handed to it is absolute.
SYN_FLOW := $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_WORK) UNIT=$(UNIT) \
  NUM_CORES=$(NUM_CORES) $(if $(SYN_PARAMS),VERILOG_TOP_PARAMS="$(SYN_PARAMS)")

export TMPDIR := /tmp

.PHONY: synth pnr pnr_top pnr_list pnr_report ram_equiv

# worst of the paths in a report, one per path group
SYN_WORST_PATH := on && /^Startpoint:/ { start = $$2 } on && /^Endpoint:/ { end = $$2 } \
  on && /slack \(/ && (worst == "" || $$1 + 0 < worst + 0) { worst = $$1; path = start " to " end } \
  END { if (path != "") print path }

# synthesis
# The area and cell count come from the flow's Yosys statistics. The setup slack is
# taken twice with ideal clocks and no wires: from the flow's post-synthesis report,
# and after high-fanout nets are buffered, which decides the result. The two read the
# same netlist and run side by side. The run folder is emptied first, except for the
# log that make pnr over the list of layout tops writes to it.
define SYN_SYNTH
	@if [ -z "$(FLOW_HOME)" ] || [ ! -f "$(FLOW_HOME)/Makefile" ]; then echo "synth: FLOW_HOME is not set"; exit 1; fi
	@mkdir -p $(SYN_WORK); find $(SYN_WORK) -mindepth 1 -maxdepth 1 ! -name pnr_all.log -exec rm -rf {} +
	@echo "synth: $(SYN_RUN), log $(SYN_WORK)/synth.log"
	@status=0; \
	timeout $(SYNTH_TIMEOUT) $(SYN_FLOW) synth > $(SYN_WORK)/synth.log 2>&1 || \
	  { echo "synth: flow failed or timed out, see $(SYN_WORK)/synth.log"; status=1; }; \
	if [ $$status -eq 0 ]; then \
	  timeout $(SYNTH_TIMEOUT) $(SYN_FLOW) synth-report > $(SYN_WORK)/synth_report.log 2>&1 & report=$$!; \
	  $(SYN_FLOW) run RUN_SCRIPT=$(abspath syn/synth_timing.tcl) RUN_LOG_NAME_STEM=synth_timing \
	    > $(SYN_WORK)/synth_timing.log 2>&1 || { echo "synth: timing after repair failed"; status=1; }; \
	  wait $$report || { echo "synth: flow report failed or timed out, see $(SYN_WORK)/synth_report.log"; status=1; }; \
	fi; \
	repaired=$(SYN_WORK)/synth_timing.log; \
	stat=$(call SYN_STAGE_DIR,reports)/synth_stat.txt; \
	timing=$(call SYN_STAGE_DIR,reports)/1_Post_synthesis.rpt; \
	area=$$(awk '/Chip area for (top )?module/ { print $$NF }' $$stat 2>/dev/null | tail -1); \
	cells=$$(awk '$$NF == "cells" { print $$1 }' $$stat 2>/dev/null | tail -1); \
	slack=$$(awk '/^worst slack max/ { print $$4 }' $$timing 2>/dev/null | tail -1); \
	path=$$(awk '/report_checks -path_delay max/ { on = 1 } /report_checks -unconstrained/ { on = 0 } $(SYN_WORST_PATH)' $$timing 2>/dev/null); \
	fixed=$$(awk '/^synth repaired/ { on = 1 } on && /^worst slack max/ { print $$4; exit }' $$repaired 2>/dev/null); \
	fixed_path=$$(awk '/^synth repaired/ { on = 1 } /^synth instances/ { on = 0 } $(SYN_WORST_PATH)' $$repaired 2>/dev/null); \
	reset=$$(awk '/^synth reset/ { on = 1 } /^synth repaired/ { on = 0 } \
	  on && /\((MET|VIOLATED)\)$$/ && (worst == "" || $$(NF - 1) + 0 < worst + 0) { worst = $$(NF - 1) } \
	  END { print worst }' $$repaired 2>/dev/null); \
	macros=$$(awk '/^=== / { list = ""; sep = "" } $$NF ~ /^fake/ { list = list sep $$NF " x" $$1; sep = ", " } \
	  END { print list }' $$stat 2>/dev/null); \
	[ -n "$$area" ] || { echo "synth: no area in $$stat"; status=1; }; \
	[ -n "$$cells" ] || { echo "synth: no cell count in $$stat"; status=1; }; \
	[ -n "$$slack" ] || { echo "synth: no worst setup slack in $$timing"; status=1; }; \
	[ -n "$$path" ] || { echo "synth: no worst path in $$timing"; status=1; }; \
	[ -n "$$fixed" ] || { echo "synth: no slack after repair in $$repaired"; status=1; }; \
	[ -n "$$fixed_path" ] || { echo "synth: no worst path after repair in $$repaired"; status=1; }; \
	if [ $$status -eq 0 ]; then \
	  python3 syn/synth_units.py $$repaired > $(SYN_WORK)/synth_units.txt || \
	    { echo "synth: timing per instance incomplete in $$repaired"; status=1; }; \
	fi; \
	if [ $$status -eq 0 ]; then \
	  { echo "unit          $(SYN_RUN)"; \
	    echo "area          $$area um2"; \
	    echo "cells         $$cells"; \
	    echo "macros        $${macros:-none}"; \
	    echo "slack raw     $$slack ps at 1739 ps"; \
	    echo "path raw      $$path"; \
	    echo "slack         $$fixed ps at 1739 ps after fanout repair"; \
	    echo "path          $$fixed_path"; \
	    echo "reset slack   $${reset:-none} ps from i_rst_n, included in the slack above"; } | tee $(SYN_WORK)/synth_summary.txt; \
	  cat $(SYN_WORK)/synth_units.txt; \
	  if [ $(SYN_SLACK_CHECK) = 1 ] && awk -v s="$$fixed" 'BEGIN { exit !(s < 0) }'; then \
	    echo "synth: negative setup slack"; status=1; fi; \
	fi; \
	if [ $$status -ne 0 ]; then echo "synth FAILED"; else echo "synth passed"; fi; \
	exit $$status
endef

synth:
	$(SYN_SYNTH)

# cells per module
# Yosys alone, with the flow's settings and the hierarchy kept, in its own work folder.
# Every module of the top is listed with its own cells, flops and macros, and the rows
# must add up to the count of the whole.
SYN_CELLS_WORK := $(abspath $(SYN_BUILD_DIR)/$(SYN_RUN)_cells)
SYN_CELLS_FLOW := $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_CELLS_WORK) UNIT=$(UNIT) \
  NUM_CORES=$(NUM_CORES) $(if $(SYN_PARAMS),VERILOG_TOP_PARAMS="$(SYN_PARAMS)")
SYN_CELLS_STAT = $(SYN_CELLS_WORK)/reports/asap7/$(UNIT)/base/synth_cells.txt

.PHONY: synth_cells

synth_cells:
	@if [ -z "$(FLOW_HOME)" ] || [ ! -f "$(FLOW_HOME)/Makefile" ]; then echo "synth_cells: FLOW_HOME is not set"; exit 1; fi
	@rm -rf $(SYN_CELLS_WORK); mkdir -p $(foreach dir,objects reports results logs,$(SYN_CELLS_WORK)/$(dir)/asap7/$(UNIT)/base)
	@echo "synth_cells: $(SYN_RUN), log $(SYN_CELLS_WORK)/synth_cells.log"
	@status=0; \
	{ $(SYN_CELLS_FLOW) yosys-dependencies && \
	  timeout $(SYNTH_TIMEOUT) $(SYN_CELLS_FLOW) run-yosys RUN_YOSYS_ARGS="-c $(abspath syn/synth_cells.tcl)"; } \
	  > $(SYN_CELLS_WORK)/synth_cells.log 2>&1 || { echo "synth_cells: yosys failed or timed out"; status=1; }; \
	if [ $$status -eq 0 ]; then \
	  awk '/^=== / { name = $$2; top = (name == "design") } \
	    !top && name != "" && $$NF == "cells" && !(name in cells) { cells[name] = $$1; order[++n] = name } \
	    !top && name != "" && $$NF ~ /^DFF/ { flops[name] += $$1 } \
	    !top && name != "" && $$NF ~ /^fake/ { macros[name] += $$1 } \
	    top && $$NF == "cells" && total == "" { total = $$1 } \
	    END { if (n == 0) { print "synth_cells: no module in the statistics"; exit 1 } \
	      if (total == "" && n == 1) total = cells[order[1]]; \
	      printf "%-48s %9s %7s %7s\n", "module", "cells", "flops", "macros"; \
	      for (i = 1; i <= n; i++) { m = order[i]; sum += cells[m]; \
	        printf "%-48s %9d %7d %7d\n", m, cells[m], flops[m], macros[m] } \
	      printf "%-48s %9d\n", "total", total; \
	      if (sum != total) { print "synth_cells: module rows add up to " sum ", not " total; exit 1 } }' \
	    $(SYN_CELLS_STAT) | tee $(SYN_CELLS_WORK)/synth_cells_summary.txt; \
	  [ $${PIPESTATUS[0]} -eq 0 ] || status=1; \
	fi; \
	if [ $$status -ne 0 ]; then echo "synth_cells FAILED"; else echo "synth_cells passed"; fi; \
	exit $$status

# Layout goes ahead when the estimate before placement misses, because placement
# buffers and resizes the paths it is based on.
SYN_SLACK_CHECK := 1
pnr_top: SYN_SLACK_CHECK := 0

# layout
# Setup and hold are read at both corners from the routed design with extracted
# parasitics. The router's DRC count is the last one it reports. The report can be
# taken again from a finished layout with make pnr_report.
define SYN_PNR_REPORT
	@status=0; \
	report=$(SYN_WORK)/pnr_report.log; \
	$(SYN_FLOW) run RUN_SCRIPT=$(abspath syn/pnr_report.tcl) RUN_LOG_NAME_STEM=pnr_report \
	  > $$report 2>&1 || { echo "pnr: report failed, see $$report"; status=1; }; \
	drc=$$(grep -h 'Number of violations' $(call SYN_STAGE_DIR,logs)/5_2_route.log 2>/dev/null | tail -1 | awk '{ print $$NF }' | tr -d .); \
	nets=$$(awk '/^pnr nets:/ { print $$3, $$5 }' $$report 2>/dev/null); \
	[ -n "$$drc" ] || { echo "pnr: no DRC count in the route log"; status=1; }; \
	[ -n "$$nets" ] || { echo "pnr: no net count in $$report"; status=1; }; \
	set -- $$nets; \
	{ echo "unit          $(SYN_RUN)"; \
	  echo "routed nets   $${1:-?} of $${2:-?}"; \
	  echo "router DRC    $${drc:-?}"; \
	  awk '/^pnr slack/ { printf "%-13s %s ps\n", $$3 " " $$4, $$5 }' $$report 2>/dev/null; } | tee $(SYN_WORK)/pnr_summary.txt; \
	[ "$${2:-0}" -gt 0 ] 2>/dev/null || { echo "pnr: no signal nets counted"; status=1; }; \
	[ "$${1:-x}" = "$${2:-y}" ] || { echo "pnr: unrouted nets"; status=1; }; \
	[ "$${drc:-x}" = 0 ] || { echo "pnr: router DRC violations"; status=1; }; \
	[ "$$(awk '/^pnr slack/ && $$5 ~ /^-?[0-9.]+$$/' $$report 2>/dev/null | wc -l)" -eq 4 ] || \
	  { echo "pnr: slack missing at a corner"; status=1; }; \
	awk '/^pnr slack/ && $$5 < 0 { bad = 1 } END { exit !bad }' $$report 2>/dev/null && { echo "pnr: negative slack"; status=1; }; \
	if [ $$status -ne 0 ]; then echo "pnr FAILED"; else echo "pnr passed"; fi; \
	exit $$status
endef

pnr_top:
	@if [ -z "$(FLOW_HOME)" ] || [ ! -f "$(FLOW_HOME)/Makefile" ]; then echo "pnr: FLOW_HOME is not set"; exit 1; fi
	$(SYN_SYNTH)
	@cells=$$(awk '$$1 == "cells" { print $$2 }' $(SYN_WORK)/synth_summary.txt); \
	if [ "$$cells" -gt $(PNR_CELL_LIMIT) ]; then \
	  echo "pnr: $(SYN_RUN) has $$cells cells, above $(PNR_CELL_LIMIT), so run a unit or reduced size"; exit 1; fi; \
	echo "pnr: $(SYN_RUN), log $(SYN_WORK)/pnr.log"; \
	timeout $(PNR_TIMEOUT) $(SYN_FLOW) finish > $(SYN_WORK)/pnr.log 2>&1 || \
	  echo "pnr: flow failed or timed out, see $(SYN_WORK)/pnr.log"
	$(SYN_PNR_REPORT)

pnr_report:
	$(SYN_PNR_REPORT)

# layout of every unit
# Plain make pnr runs make pnr_top on each line of the list, PNR_JOBS at a time, once
# for a top and parameters that several lines share. A run that fails does not stop
# the others. Each run ends its log with the exit code, which the summary reads.
PNR_LIST ?= syn/layout_tops.txt
PNR_JOBS ?= 1
SYN_TOPS := python3 syn/layout_tops.py
SYN_TOPS_ARGS := $(PNR_LIST) rtl/top/brg_top.sv

pnr_list:
	@$(SYN_TOPS) list $(SYN_TOPS_ARGS)

ifeq ($(UNIT),brg_top)
pnr: pnr_list
	@mkdir -p $(SYN_BUILD_DIR); rm -f $(SYN_BUILD_DIR)/pnr_all.txt
	@runs=$$($(SYN_TOPS) runs $(SYN_TOPS_ARGS)) || exit 1; \
	for run in $$(cut -d ' ' -f 1 <<< "$$runs"); do rm -f $(SYN_BUILD_DIR)/$$run/pnr_all.log; done; \
	xargs -L 1 -P $(PNR_JOBS) sh -c 'run=$$1 top=$$2; shift 2; log=$(SYN_BUILD_DIR)/$$run/pnr_all.log; \
	  mkdir -p $(SYN_BUILD_DIR)/$$run; echo "pnr: $$run started, log $$log"; \
	  $(MAKE) --no-print-directory pnr_top UNIT=$$top PARAMS="$$*" NUM_CORES=$(NUM_CORES) > $$log 2>&1; \
	  status=$$?; echo "exit $$status" >> $$log; echo "pnr: $$run ended with exit code $$status"' sh <<< "$$runs"; \
	$(SYN_TOPS) summary $(SYN_TOPS_ARGS) $(SYN_BUILD_DIR) | tee $(SYN_BUILD_DIR)/pnr_all.txt; \
	exit $${PIPESTATUS[0]}
else
pnr: pnr_top
endif

# equivalence of the tiled RAM wrappers with the behavioral ones
# The behavioral wrappers are renamed in the build folder so that both can be built
# into one testbench.
SYN_EQUIV_DIR := $(SYN_BUILD_DIR)/equiv
SYN_EQUIV_SEED ?= 1

ram_equiv:
	@mkdir -p $(SYN_EQUIV_DIR)
	@sed 's/^module brg_ram_1p\b/module brg_ref_ram_1p/' rtl/lib/brg_ram_1p.sv > $(SYN_EQUIV_DIR)/brg_ref_ram_1p.sv
	@sed 's/^module brg_ram_2p\b/module brg_ref_ram_2p/' rtl/lib/brg_ram_2p.sv > $(SYN_EQUIV_DIR)/brg_ref_ram_2p.sv
	@verilator --binary --timing --assert --x-initial unique -O2 -CFLAGS -O2 -j 2 \
	  -Mdir $(SYN_EQUIV_DIR)/obj -o sim.bin --top-module brg_ram_equiv_tb \
	  syn/ram/brg_ram_syn_pkg.sv syn/ram/brg_ram_macro_1p.sv syn/ram/brg_ram_macro_2p.sv \
	  syn/ram/brg_ram_1p.sv syn/ram/brg_ram_2p.sv syn/macros/*.v \
	  $(SYN_EQUIV_DIR)/brg_ref_ram_1p.sv $(SYN_EQUIV_DIR)/brg_ref_ram_2p.sv \
	  syn/test/brg_ram_1p_equiv.sv syn/test/brg_ram_2p_equiv.sv syn/test/brg_ram_equiv_tb.sv \
	  > $(SYN_EQUIV_DIR)/build.log 2>&1 || { echo "ram_equiv: build failed, see $(SYN_EQUIV_DIR)/build.log"; exit 1; }
	@timeout 600 $(SYN_EQUIV_DIR)/obj/sim.bin +verilator+rand+reset+2 +verilator+seed+$(SYN_EQUIV_SEED) \
	  > $(SYN_EQUIV_DIR)/sim.log 2>&1; rc=$$?; \
	grep -v '^- ' $(SYN_EQUIV_DIR)/sim.log; \
	if [ $$rc -eq 0 ] && grep -qx 'TEST PASSED' $(SYN_EQUIV_DIR)/sim.log && \
	   ! grep -qE '^(%Error|%Fatal|FAIL)' $(SYN_EQUIV_DIR)/sim.log; then echo "ram_equiv passed"; \
	else echo "ram_equiv FAILED"; exit 1; fi

# equivalence of the flop map with the synthesis tool's models of the same cells
# The map's modules carry the tool's cell names, so they are renamed in the build folder.
SYN_MAP_DIR := $(SYN_BUILD_DIR)/dff_map
SYN_MAP_CELLS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell

.PHONY: dff_map_equiv

dff_map_equiv:
	@if [ ! -d "$(SYN_MAP_CELLS)" ]; then echo "dff_map_equiv: FLOW_HOME is not set"; exit 1; fi
	@mkdir -p $(SYN_MAP_DIR)
	@sed 's/^module \$$_\([A-Z0-9_]*\)_ /module brg_map_\1 /' syn/brg_dff_map.v > $(SYN_MAP_DIR)/brg_map.v
	@iverilog -g2012 -s brg_dff_map_tb -o $(SYN_MAP_DIR)/sim.vvp syn/test/brg_dff_map_tb.sv $(SYN_MAP_DIR)/brg_map.v \
	  $$(yosys-config --datdir)/simcells.v $(SYN_MAP_CELLS)/asap7sc7p5t_SIMPLE_RVT_TT_201020.v \
	  $(SYN_MAP_CELLS)/asap7sc7p5t_SEQ_RVT_TT_220101.v > $(SYN_MAP_DIR)/build.log 2>&1 || \
	  { echo "dff_map_equiv: build failed, see $(SYN_MAP_DIR)/build.log"; exit 1; }
	@timeout 600 vvp -n $(SYN_MAP_DIR)/sim.vvp > $(SYN_MAP_DIR)/sim.log 2>&1; rc=$$?; \
	grep -E '^(flop types|FAIL)' $(SYN_MAP_DIR)/sim.log | head -20; \
	if [ $$rc -eq 0 ] && grep -qx 'TEST PASSED' $(SYN_MAP_DIR)/sim.log && ! grep -q '^FAIL' $(SYN_MAP_DIR)/sim.log; then \
	  echo "dff_map_equiv passed"; else echo "dff_map_equiv FAILED"; exit 1; fi

# gate-level check of the synthesized top, outside CI
# The netlist of make synth is simulated twice: from X in Icarus, with idle inputs
# through reset, and in Verilator as instance u_top_a of the top testbench, beside an
# RTL u_top_b. Its modules are renamed in the build folder so that the RTL ones of
# u_top_b can share the simulation. The cover bind files are left out.
GATE_DIR := $(SYN_BUILD_DIR)/gate
GATE_NETLIST := $(abspath $(SYN_BUILD_DIR))/brg_top/results/asap7/brg_top/base/1_2_yosys.v
GATE_CELLS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_COMB_CELLS := $(addprefix $(GATE_CELLS)/asap7sc7p5t_, \
  SIMPLE_RVT_TT_201020.v AO_RVT_TT_201020.v OA_RVT_TT_201020.v INVBUF_RVT_TT_201020.v)
GATE_MACROS := $(sort $(wildcard syn/macros/*.v))
GATE_XCHECK_CYCLES ?= 6000
GATE_XCHECK_TIMEOUT ?= 3600
GATE_TEST ?= smoke
GATE_SEED ?= 1
GATE_JOBS ?= 2
GATE_BUILD_TIMEOUT ?= 7200
GATE_TEST_TIMEOUT ?= 3600
GATE_TIME = /usr/bin/time -f "%e s %M kB" -o

# pass when a log has a TEST PASSED line and no failure, as in make test
GATE_VERDICT = if [ $$rc -eq 124 ]; then echo "$(1): FAIL time-out"; status=1; \
  elif [ $$rc -ne 0 ]; then echo "$(1): FAIL exit code $$rc, see $(2)"; status=1; \
  elif grep -qE '^(%Error|%Fatal|FAIL)' $(2); then echo "$(1): FAIL error in $(2)"; status=1; \
  elif ! grep -qx 'TEST PASSED' $(2); then echo "$(1): FAIL no TEST PASSED line in $(2)"; status=1; \
  else echo "$(1): passed"; fi

.PHONY: gate gate_xcheck gate_top gate_netlist

gate_netlist:
	@if [ -z "$(FLOW_HOME)" ] || [ ! -d "$(GATE_CELLS)" ]; then echo "gate: FLOW_HOME is not set"; exit 1; fi
	@if [ ! -s $(GATE_NETLIST) ]; then echo "gate: no netlist at $(GATE_NETLIST), run make synth first"; exit 1; fi
	@mkdir -p $(GATE_DIR)

# X check
# Icarus reads the PDK's own cell models, whose flops start unknown. A port whose width
# differs from the testbench fails the build.
gate_xcheck: gate_netlist
	@status=0; log=$(GATE_DIR)/xcheck_build.log; \
	echo "gate_xcheck: building, log $$log"; \
	$(GATE_TIME) $(GATE_DIR)/xcheck_build.time iverilog -g2012 -s brg_gate_xcheck_tb \
	  -o $(GATE_DIR)/xcheck.vvp syn/gate/brg_gate_xcheck_tb.sv $(GATE_NETLIST) $(GATE_COMB_CELLS) \
	  $(GATE_CELLS)/asap7sc7p5t_SEQ_RVT_TT_220101.v $(GATE_CELLS)/empty.v $(GATE_MACROS) > $$log 2>&1 || \
	  { echo "gate_xcheck: build failed, see $$log"; status=1; }; \
	if grep -E 'Port .* expects|: error|syntax error' $$log; then echo "gate_xcheck: port mismatch or error in $$log"; status=1; fi; \
	echo "gate_xcheck: build $$(tail -1 $(GATE_DIR)/xcheck_build.time)"; \
	if [ $$status -eq 0 ]; then \
	  sim=$(GATE_DIR)/xcheck.log; \
	  $(GATE_TIME) $(GATE_DIR)/xcheck_run.time timeout $(GATE_XCHECK_TIMEOUT) \
	    vvp -n $(GATE_DIR)/xcheck.vvp +cycles=$(GATE_XCHECK_CYCLES) > $$sim 2>&1; rc=$$?; \
	  grep -E '^(start|checked|idle|FAIL)' $$sim | head -50; \
	  echo "gate_xcheck: run $$(tail -1 $(GATE_DIR)/xcheck_run.time)"; \
	  $(call GATE_VERDICT,gate_xcheck,$$sim); \
	fi; \
	exit $$status

# top-level test
# Verilator cannot read the PDK's flop tables, so the flops come from the flow's dff.v
# and syn/gate/brg_gate_flops.v. The cell files set a timescale, so they follow the
# testbench, whose delays are in the default unit.
# One Verilator run of the whole netlist was stopped for lack of memory at 7.7 GB while
# still reading it. So each module of the netlist goes to a file of its own in a
# library folder, and each unit below the netlist top of GATE_BLOCK_CELLS cells or more
# is verilated alone into a library. The testbench build reads the library wrappers,
# the netlist top and the smaller units. A library is built again only when it is older
# than the netlist, a model or the renaming script.
# Verilator orders whole vectors, and many vectors of the netlist feed back into
# themselves through other bits. It reports these as combinational loops (UNOPTFLAT),
# which cost speed, not correctness. The C++ is compiled at -O0, because the build
# takes far longer than the test.
GATE_BLOCK_CELLS ?= 10000
GATE_BLOCK_JOBS ?= 2
GATE_BLOCK_DEPS := $(GATE_NETLIST) $(GATE_MACROS) syn/gate/brg_gate_flops.v syn/gate/brg_gate_rename.py
GATE_VERILATOR_FLAGS := --x-initial unique --timescale 1ps/1ps -Wno-SPECIFYIGN -Wno-UNOPTFLAT -CFLAGS -O0
GATE_MODELS := $(GATE_COMB_CELLS) $(GATE_CELLS)/dff.v syn/gate/brg_gate_flops.v $(GATE_CELLS)/empty.v $(GATE_MACROS)

gate_top: gate_netlist
	@status=0; \
	rm -rf $(GATE_DIR)/netlist $(GATE_DIR)/top; mkdir -p $(GATE_DIR)/blocks; \
	python3 syn/gate/brg_gate_rename.py gate_ brg_top $(GATE_NETLIST) $(GATE_DIR)/netlist \
	  $(GATE_BLOCK_CELLS) > $(GATE_DIR)/blocks.txt || status=1; \
	grep -v -e '^dv/cover/' -e '^dv/top/brg_top_tb.sv' dv/top/tb.f > $(GATE_DIR)/tb.f; \
	sed -e 's/^\( *\)brg_top u_top_a (/\1gate_brg_top u_top_a (/' dv/top/brg_top_tb.sv > $(GATE_DIR)/brg_gate_top_tb.sv; \
	if [ "$$(grep -c '^ *gate_brg_top u_top_a (' $(GATE_DIR)/brg_gate_top_tb.sv)" != 1 ]; then \
	  echo "gate_top: instance u_top_a not found in dv/top/brg_top_tb.sv"; status=1; fi; \
	if [ $$status -eq 0 ]; then \
	  echo "gate_top: building $$(wc -l < $(GATE_DIR)/blocks.txt) blocks, logs in $(GATE_DIR)/blocks"; \
	  $(GATE_TIME) $(GATE_DIR)/blocks_build.time timeout $(GATE_BUILD_TIMEOUT) \
	    xargs -P $(GATE_BLOCK_JOBS) -I {} sh -c 'for f in $(GATE_BLOCK_DEPS); do \
	        [ $(GATE_DIR)/blocks/{}/lib{}.a -nt $$f ] || { rm -rf $(GATE_DIR)/blocks/{}; break; }; done; \
	      [ -f $(GATE_DIR)/blocks/{}/lib{}.a ] && exit 0; \
	      $(GATE_TIME) $(GATE_DIR)/blocks/{}.time \
	      verilator --cc --build --lib-create {} --top-module {} -j 2 $(GATE_VERILATOR_FLAGS) \
	      $(GATE_DIR)/netlist/{}.v $(GATE_MODELS) -y $(GATE_DIR)/netlist -Mdir $(GATE_DIR)/blocks/{} \
	      > $(GATE_DIR)/blocks/{}.log 2>&1 || { echo "gate_top: build of {} failed"; exit 255; }' \
	    < $(GATE_DIR)/blocks.txt || { echo "gate_top: block build failed"; status=1; }; \
	  echo "gate_top: blocks $$(tail -1 $(GATE_DIR)/blocks_build.time), largest \
	    $$(cat $(GATE_DIR)/blocks/*.time | awk '{ print $$3 }' | sort -n | tail -1) kB"; \
	fi; \
	if [ $$status -eq 0 ]; then \
	  log=$(GATE_DIR)/top_build.log; \
	  echo "gate_top: building the testbench, log $$log"; \
	  $(GATE_TIME) $(GATE_DIR)/top_build.time timeout $(GATE_BUILD_TIMEOUT) \
	    verilator --binary --timing --assert -j $(GATE_JOBS) $(GATE_VERILATOR_FLAGS) \
	    -f $(GATE_DIR)/tb.f $(GATE_DIR)/brg_gate_top_tb.sv $(GATE_DIR)/netlist/gate_brg_top.v $(GATE_MODELS) \
	    $$(sed 's|.*|$(GATE_DIR)/blocks/&/&.sv|' $(GATE_DIR)/blocks.txt) \
	    $$(sed 's|.*|$(abspath $(GATE_DIR))/blocks/&/lib&.a|' $(GATE_DIR)/blocks.txt) -y $(GATE_DIR)/netlist \
	    --top-module brg_top_tb -Mdir $(GATE_DIR)/top -o sim.bin > $$log 2>&1 || \
	    { echo "gate_top: build failed, see $$log"; status=1; }; \
	  echo "gate_top: testbench build $$(tail -1 $(GATE_DIR)/top_build.time)"; \
	fi; \
	if [ $$status -eq 0 ]; then \
	  sim=$(GATE_DIR)/top_$(GATE_TEST).$(GATE_SEED).log; \
	  $(GATE_TIME) $(GATE_DIR)/top_run.time timeout $(GATE_TEST_TIMEOUT) $(GATE_DIR)/top/sim.bin \
	    +test=$(GATE_TEST) +seed=$(GATE_SEED) +verilator+rand+reset+2 +verilator+seed+$(GATE_SEED) \
	    > $$sim 2>&1; rc=$$?; \
	  grep -E '^(scoreboard|test |FAIL)' $$sim | head -30; \
	  echo "gate_top: run $$(tail -1 $(GATE_DIR)/top_run.time)"; \
	  $(call GATE_VERDICT,gate_top $(GATE_TEST) $(GATE_SEED),$$sim); \
	fi; \
	exit $$status

gate:
	@status=0; \
	$(MAKE) --no-print-directory gate_xcheck || status=1; \
	$(MAKE) --no-print-directory gate_top || status=1; \
	if [ $$status -ne 0 ]; then echo "gate FAILED"; else echo "gate passed"; fi; \
	exit $$status
