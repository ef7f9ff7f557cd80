# ============================================================================
# gatesim.mk : Icarus test of a netlist or its RTL from X
# ============================================================================

# GATE_CONFIG selects the build: reduced (default) or layout
# GATE_SOURCE selects the design under test: netlist (default) or rtl
GATE_CONFIG   ?= reduced
GATE_SOURCE   ?= netlist
GATE_TIMEOUT  ?= 1800
GATE_STDCELL   = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS     = $(addprefix $(GATE_STDCELL)/asap7sc7p5t_, \
                 SIMPLE_RVT_TT_201020.v INVBUF_RVT_TT_201020.v AO_RVT_TT_201020.v \
                 OA_RVT_TT_201020.v SEQ_RVT_TT_220101.v)

# ----------------------------------------------------------------------------
# Reduced build
# ----------------------------------------------------------------------------
ifeq ($(GATE_CONFIG),reduced)
GATE_NETLIST  ?= $(abspath $(BUILD)/synth/reduced/results/asap7/smb_top/base/1_2_yosys.v)
GATE_NEEDS     = make synth SMB_CONFIG=reduced BUILD=$(BUILD)
GATE_DIR      := $(BUILD)/gatesim/$(GATE_SOURCE)
GATE_BENCH    := tb_gate
GATE_ROOTS    := -s tb_gate
GATE_TB       := dv/gate/tb_gate.v dv/gate/gate_sram.v dv/gate/gate_rf.v dv/gate/gate_rom.v \
                 dv/gate/gate_fuse.v
GATE_HEADERS  := dv/gate/gate_tb_tasks.vh dv/gate/gate_rom_data.vh
GATE_RTL      := $(filter %.v,$(shell cat $(REDUCED_F)))
GATE_FLAGS    := $(INCLUDES)
GATE_TOP      := smb_top
endif

# ----------------------------------------------------------------------------
# Layout build
# ----------------------------------------------------------------------------
# The file list gives the RTL, the shape defines and the -G values of the
# build. The defines reach the testbench too, which takes its widths from
# smb_defs.vh. The -G values set the testbench's own parameters, and it stops
# unless they are those of the layout. The RAM wrapper is replaced by its
# ASAP7 body, which is built on the fakeram and fakeregfile macros.
ifeq ($(GATE_CONFIG),layout)
GATE_FILE_LIST := rtl/smb_layout.f
GATE_NETLIST  ?= $(abspath $(BUILD)/pnr/layout/results/asap7/smb_layout/base/6_final.v)
GATE_NEEDS     = make pnr BUILD=$(BUILD)
GATE_DIR      := $(BUILD)/gatesim/layout/$(GATE_SOURCE)
GATE_BENCH    := tb_layout
GATE_ROOTS    := -s tb_layout -s gate_macro_ctl
GATE_TB       := dv/gate/tb_layout.v dv/gate/gate_macro_ctl.v dv/gate/gate_fuse.v \
                 dv/gate/fakeram7_256x34.v dv/gate/fakeregfile_32x46.v \
                 dv/gate/fakeregfile_64x64.v dv/gate/gate_regfile.v
GATE_HEADERS  := dv/gate/gate_tb_tasks.vh dv/gate/gate_macro_fault.vh
GATE_WORDS    := $(shell cat $(GATE_FILE_LIST) 2>/dev/null)
GATE_OTHER    := $(filter-out %.v +define+% +incdir+% -G%,$(GATE_WORDS))
GATE_RTL      := $(patsubst rtl/smb_ram_1r1w.v,syn/asap7/smb_ram_1r1w.v, \
                 $(filter-out syn/smb_layout.v,$(filter %.v,$(GATE_WORDS)))) syn/smb_layout.v \
                 syn/smb_layout_sram.v
GATE_DEFINES  := $(subst +, ,$(patsubst +define+%,%,$(filter +define+%,$(GATE_WORDS))))
GATE_FLAGS    := $(patsubst +incdir+%,-I%,$(filter +incdir+%,$(GATE_WORDS))) \
                 $(addprefix -D,$(GATE_DEFINES)) \
                 $(patsubst -G%,-Ptb_layout.%,$(filter -G%,$(GATE_WORDS)))
GATE_TOP      := smb_layout
endif

ifeq ($(GATE_SOURCE),rtl)
GATE_DUT       = -DGATE_RTL $(GATE_RTL)
else
GATE_DUT       = $(GATE_NETLIST) $(GATE_CELLS)
endif

# ----------------------------------------------------------------------------
# Gate-level test
# ----------------------------------------------------------------------------
# GATE_HEADERS are the testbench includes, which are found through -Idv/gate.
#
# The netlist is the one that make synth SMB_CONFIG=reduced or make pnr leaves
# in the same build folder. It is not built here because synthesis and layout
# take far longer than the test. The cell models print "sorry" notes for
# timing paths that Icarus skips, and those are dropped from the compile
# output. A port width warning means the testbench and the netlist disagree
# on the configuration, so it stops the run.
#
# The routed netlist has a clock tree whose buffers have no delay in this
# simulation, so a flop on a deep leaf could take the new output of a flop on
# a shallow one at the same edge. Every clknet_*_clk and clknet_*_tck net is
# therefore forced to its root clock by a generated include.
.PHONY: gatesim
gatesim:
	@case "$(GATE_CONFIG)" in reduced|layout) ;; \
	  *) echo "GATE_CONFIG must be reduced or layout" >&2; exit 1 ;; esac
	@case "$(GATE_SOURCE)" in netlist|rtl) ;; \
	  *) echo "GATE_SOURCE must be netlist or rtl" >&2; exit 1 ;; esac
ifeq ($(GATE_CONFIG),layout)
	@test -f $(GATE_FILE_LIST) || { echo "no file list $(GATE_FILE_LIST)" >&2; false; }
	@test -z "$(strip $(GATE_OTHER))" || \
	  { echo "$(GATE_FILE_LIST): cannot pass '$(GATE_OTHER)' to Icarus" >&2; false; }
ifeq ($(GATE_SOURCE),rtl)
	@for source in $(GATE_RTL); do \
	  test -f $$source || { echo "no source $$source" >&2; exit 1; }; \
	done
endif
endif
ifneq ($(GATE_SOURCE),rtl)
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow folder" >&2; false; }
	@test -f "$(GATE_NETLIST)" || { echo "no netlist $(GATE_NETLIST)," \
	  "run $(GATE_NEEDS) first" >&2; false; }
	@for cells in $(GATE_CELLS); do \
	  test -f $$cells || { echo "no cell models $$cells" >&2; exit 1; }; \
	done
endif
	@for header in $(GATE_HEADERS); do \
	  test -f $$header || { echo "no include $$header" >&2; exit 1; }; \
	done
	@mkdir -p $(GATE_DIR)
	@clock_forces=""; \
	if [ "$(GATE_CONFIG)" = layout ] && [ "$(GATE_SOURCE)" = netlist ]; then \
	  { grep -oE '\bclknet_[A-Za-z0-9_]*_(clk|tck)\b' $(GATE_NETLIST) || true; } | sort -u \
	    | sed -E 's/^(.*_(clk|tck))$$/force u_dut.\1 = \2;/' > $(GATE_DIR)/gate_clock_forces.vh; \
	  echo "gatesim: $$(wc -l < $(GATE_DIR)/gate_clock_forces.vh) clock tree nets forced" \
	    "to their root"; \
	  clock_forces="-DGATE_CLOCK_FORCES -I$(GATE_DIR)"; \
	fi; \
	start=$$(date +%s); \
	iverilog -g2005 -o $(GATE_DIR)/$(GATE_BENCH).vvp $(GATE_ROOTS) $(GATE_FLAGS) -Idv/gate \
	  $$clock_forces $(GATE_DUT) $(GATE_TB) > $(GATE_DIR)/compile.log 2>&1 \
	  || { grep -v 'sorry: ifnone' $(GATE_DIR)/compile.log >&2; exit 1; }; \
	grep -v 'sorry: ifnone' $(GATE_DIR)/compile.log || true; \
	if grep -Eq 'Port .* expects [0-9]+ bit' $(GATE_DIR)/compile.log; then \
	  echo "port widths of $(GATE_TOP) differ from the testbench" >&2; exit 1; \
	fi; \
	compiled=$$(date +%s); \
	timeout -k 10 $(GATE_TIMEOUT) vvp -n $(GATE_DIR)/$(GATE_BENCH).vvp > $(GATE_DIR)/sim.log 2>&1 \
	  && rc=0 || rc=$$?; \
	finished=$$(date +%s); \
	cat $(GATE_DIR)/sim.log; \
	echo "gatesim $(GATE_CONFIG) $(GATE_SOURCE): compile $$((compiled - start)) s," \
	  "simulation $$((finished - compiled)) s, exit $$rc"; \
	[ $$rc -eq 0 ] && grep -Eq '^PASS $(GATE_BENCH)' $(GATE_DIR)/sim.log \
	  && ! grep -Eq '^(FAIL|ERROR)' $(GATE_DIR)/sim.log
