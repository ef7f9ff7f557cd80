# ============================================================================
# Makefile : scheduler unit testbench, reduced and full tile
# ============================================================================

SHELL   := bash
ROOT    ?= ../../..
BUILD   ?= $(ROOT)/build/unit_scheduler
SEED    ?= 1

RTL     := $(ROOT)/rtl/smb_scheduler.v $(ROOT)/rtl/sva/smb_scheduler_checker.sv
SOURCES := $(CURDIR)/tb_scheduler.cpp $(CURDIR)/sched_model.cpp
VFLAGS  := --cc --exe --build --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
           -I$(ROOT)/rtl/include --top-module smb_scheduler -j 4 -CFLAGS "-O1 -std=c++17"

REDUCED := -GNUM_A=4 -GNUM_B=2 -GNUM_C=2 -GNUM_D=2
FULL    := -GNUM_A=24 -GNUM_B=16 -GNUM_C=6 -GNUM_D=2

.PHONY: all test clean
all: $(BUILD)/reduced/tb_scheduler $(BUILD)/full/tb_scheduler

$(BUILD)/reduced/tb_scheduler: $(RTL) $(SOURCES) sched_model.h
	mkdir -p $(BUILD)/reduced
	verilator $(VFLAGS) $(REDUCED) -CFLAGS -DSMB_CFG_REDUCED --Mdir $(BUILD)/reduced \
	  -o tb_scheduler $(RTL) $(SOURCES)

$(BUILD)/full/tb_scheduler: $(RTL) $(SOURCES) sched_model.h
	mkdir -p $(BUILD)/full
	verilator $(VFLAGS) $(FULL) -CFLAGS -DSMB_CFG_FULL --Mdir $(BUILD)/full \
	  -o tb_scheduler $(RTL) $(SOURCES)

test: all
	$(BUILD)/reduced/tb_scheduler --seed $(SEED)
	$(BUILD)/full/tb_scheduler --seed $(SEED)

clean:
	rm -rf $(BUILD)/reduced $(BUILD)/full
