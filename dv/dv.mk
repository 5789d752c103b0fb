# ============================================================================
# dv.mk : testbench builds and test runs
# ============================================================================
# Included from the project Makefile or run as make -f dv/dv.mk from the
# repository root.

DV_BUILD     ?= build/dv
DV_JOBS      ?= 2
VERILATOR    ?= verilator

DV_TB_SRCS    = $(DV_MODEL)/gk_model_pkg.sv \
                dv/tb/gk_reg_map.sv \
                dv/agents/gk_axi_if.sv \
                dv/agents/gk_mem_if.sv \
                dv/agents/gk_apb_if.sv \
                dv/tb/gk_ctrl_if.sv \
                dv/agents/gk_axi_checker.sv \
                dv/agents/gk_apb_checker.sv \
                dv/tb/gk_slc_checks.sv \
                dv/tb/gk_tb_top.sv
DV_TB_DEPS    = $(wildcard dv/tb/*.sv dv/agents/*.sv dv/mem/*.sv dv/tests/*.sv dv/tests/*.svh \
                           dv/model/*.c dv/model/*.h rtl/*/*.v rtl/*/*.vh rtl/*/*.sv rtl/*.f)
DV_CHECKERS   = $(wildcard rtl/checkers/*.sv)
DV_MODEL    ?= dv/model
DV_MODEL_SRCS = $(DV_MODEL)/gk_model.c

# Design sources, replaceable by a shell of the top for testbench work
DV_RTL_LARGE ?= -f rtl/gk_slc_large.f $(DV_CHECKERS)
DV_RTL_SMALL ?= -f rtl/gk_slc_small.f $(DV_CHECKERS)

DV_VFLAGS     = --binary --timing --assert -j $(DV_JOBS) --build-jobs $(DV_JOBS) \
                --x-assign unique --x-initial unique \
                -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD -Wno-MULTIDRIVEN \
                +incdir+rtl/include +incdir+dv/agents +incdir+dv/mem +incdir+dv/tb \
                +incdir+dv/tests \
                -CFLAGS -I$(abspath $(DV_MODEL)) \
                -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 \
                --top-module gk_tb_top

.PHONY: dv-build dv-build-large dv-build-small dv-test dv-loopback dv-standin

dv-build: dv-build-large dv-build-small

dv-build-large: $(DV_BUILD)/large/Vgk_tb_top

dv-build-small: $(DV_BUILD)/small/Vgk_tb_top

$(DV_BUILD)/large/Vgk_tb_top: $(DV_TB_DEPS)
	@mkdir -p $(DV_BUILD)
	$(VERILATOR) $(DV_VFLAGS) $(DV_RTL_LARGE) $(DV_TB_SRCS) \
	    $(DV_MODEL_SRCS) -Mdir $(DV_BUILD)/large -o Vgk_tb_top > $(DV_BUILD)/large.log 2>&1 \
	    || { tail -40 $(DV_BUILD)/large.log; exit 1; }

$(DV_BUILD)/small/Vgk_tb_top: $(DV_TB_DEPS)
	@mkdir -p $(DV_BUILD)
	$(VERILATOR) $(DV_VFLAGS) +define+GK_BUILD_SMALL $(DV_RTL_SMALL) \
	    $(DV_TB_SRCS) $(DV_MODEL_SRCS) -Mdir $(DV_BUILD)/small -o Vgk_tb_top \
	    > $(DV_BUILD)/small.log 2>&1 || { tail -40 $(DV_BUILD)/small.log; exit 1; }

# The environment against a behavioural stand-in for the design
$(DV_BUILD)/standin/Vgk_tb_top: $(DV_TB_DEPS)
	@mkdir -p $(DV_BUILD)
	$(VERILATOR) $(DV_VFLAGS) +define+GK_TB_STANDIN +incdir+rtl/include $(DV_TB_SRCS) \
	    dv/tb/gk_slc_standin.sv \
	    $(DV_MODEL_SRCS) -Mdir $(DV_BUILD)/standin -o Vgk_tb_top > $(DV_BUILD)/standin.log 2>&1 \
	    || { tail -40 $(DV_BUILD)/standin.log; exit 1; }

dv-standin: $(DV_BUILD)/standin/Vgk_tb_top

# Environment self-test: agents and memory models through a behavioural bridge
DV_LOOP_SRCS  = $(DV_MODEL)/gk_model_pkg.sv dv/tb/gk_reg_map.sv dv/agents/gk_axi_if.sv \
                dv/agents/gk_mem_if.sv dv/agents/gk_apb_if.sv dv/tb/gk_ctrl_if.sv \
                dv/agents/gk_axi_checker.sv dv/tb/gk_loopback_top.sv

$(DV_BUILD)/loopback/Vgk_loopback_top: $(DV_TB_DEPS)
	@mkdir -p $(DV_BUILD)
	$(VERILATOR) $(subst gk_tb_top,gk_loopback_top,$(DV_VFLAGS)) $(DV_LOOP_SRCS) \
	    $(DV_MODEL_SRCS) -Mdir $(DV_BUILD)/loopback -o Vgk_loopback_top \
	    > $(DV_BUILD)/loopback.log 2>&1 || { tail -40 $(DV_BUILD)/loopback.log; exit 1; }

dv-loopback: $(DV_BUILD)/loopback/Vgk_loopback_top

dv-test:
	dv/run_tests.sh
