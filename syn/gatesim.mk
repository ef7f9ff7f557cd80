# ============================================================================
# gatesim.mk : Icarus test of the reduced netlist from X
# ============================================================================

# GATE_SOURCE selects the design under test: netlist (default) or rtl
GATE_SOURCE   ?= netlist
GATE_TIMEOUT  ?= 1800
GATE_NETLIST  ?= $(abspath $(BUILD)/synth/reduced/results/asap7/smb_top/base/1_2_yosys.v)
GATE_DIR      := $(BUILD)/gatesim/$(GATE_SOURCE)
GATE_TB       := dv/gate/tb_gate.v $(filter-out dv/gate/tb_gate.v,$(wildcard dv/gate/*.v))
GATE_RTL      := $(filter %.v,$(shell cat $(REDUCED_F)))
GATE_STDCELL   = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS     = $(addprefix $(GATE_STDCELL)/asap7sc7p5t_, \
                 SIMPLE_RVT_TT_201020.v INVBUF_RVT_TT_201020.v AO_RVT_TT_201020.v \
                 OA_RVT_TT_201020.v SEQ_RVT_TT_220101.v)

ifeq ($(GATE_SOURCE),rtl)
GATE_DUT       = -DGATE_RTL $(GATE_RTL)
else
GATE_DUT       = $(GATE_NETLIST) $(GATE_CELLS)
endif

# ----------------------------------------------------------------------------
# Gate-level test
# ----------------------------------------------------------------------------
# The netlist is the one that make synth SMB_CONFIG=reduced leaves in the same
# build folder. It is not built here because synthesis takes a quarter of an
# hour. The cell models print "sorry" notes for timing paths that Icarus
# skips, and those are dropped from the compile output. A port width warning
# means the testbench and the netlist disagree on the configuration, so it
# stops the run.
.PHONY: gatesim
gatesim:
	@case "$(GATE_SOURCE)" in netlist|rtl) ;; \
	  *) echo "GATE_SOURCE must be netlist or rtl" >&2; exit 1 ;; esac
ifneq ($(GATE_SOURCE),rtl)
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow folder" >&2; false; }
	@test -f "$(GATE_NETLIST)" || { echo "no netlist $(GATE_NETLIST)," \
	  "run make synth SMB_CONFIG=reduced BUILD=$(BUILD) first" >&2; false; }
	@for cells in $(GATE_CELLS); do \
	  test -f $$cells || { echo "no cell models $$cells" >&2; exit 1; }; \
	done
endif
	@mkdir -p $(GATE_DIR)
	@start=$$(date +%s); \
	iverilog -g2005 -o $(GATE_DIR)/tb_gate.vvp -s tb_gate $(INCLUDES) -Idv/gate \
	  $(GATE_DUT) $(GATE_TB) > $(GATE_DIR)/compile.log 2>&1 \
	  || { grep -v 'sorry: ifnone' $(GATE_DIR)/compile.log >&2; exit 1; }; \
	grep -v 'sorry: ifnone' $(GATE_DIR)/compile.log || true; \
	if grep -Eq 'Port .* expects [0-9]+ bits, got' $(GATE_DIR)/compile.log; then \
	  echo "port widths of smb_top differ from the testbench" >&2; exit 1; \
	fi; \
	compiled=$$(date +%s); \
	timeout -k 10 $(GATE_TIMEOUT) vvp -n $(GATE_DIR)/tb_gate.vvp > $(GATE_DIR)/sim.log 2>&1 \
	  && rc=0 || rc=$$?; \
	finished=$$(date +%s); \
	cat $(GATE_DIR)/sim.log; \
	echo "gatesim $(GATE_SOURCE): compile $$((compiled - start)) s," \
	  "simulation $$((finished - compiled)) s, exit $$rc"; \
	[ $$rc -eq 0 ] && grep -Eq '^PASS tb_gate' $(GATE_DIR)/sim.log \
	  && ! grep -Eq '^(FAIL|ERROR)' $(GATE_DIR)/sim.log
