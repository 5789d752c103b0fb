# ============================================================================
# dv.mk : testbench builds
# ============================================================================
# Run as make -f dv/dv.mk from the repository root, usually by run_tests.sh.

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
                dv/tb/gk_tb_top.sv \
                $(DV_COVER_SRCS)
DV_TB_DEPS    = $(wildcard dv/coverage/*.vlt dv/tb/*.sv dv/agents/*.sv dv/mem/*.sv dv/tests/*.sv dv/tests/*.svh \
                           dv/model/*.c dv/model/*.h rtl/*/*.v rtl/*/*.vh rtl/*/*.sv rtl/*.f)
DV_CHECKERS   = $(wildcard rtl/checkers/*.sv)

# The cover points read signals inside the units, so a gate-level build,
# which defines GK_GATES, sets this empty.
DV_COVER_SRCS ?= dv/tb/gk_coverage.sv

DV_MODEL    ?= dv/model
DV_MODEL_SRCS = $(DV_MODEL)/gk_model.c

# Design sources, replaceable by a shell of the top for testbench work
DV_RTL_LARGE ?= -f rtl/gk_slc_large.f $(DV_CHECKERS)
DV_RTL_SMALL ?= -f rtl/gk_slc_small.f $(DV_CHECKERS)

# ----------------------------------------------------------------------------
# Compiler cache
# ----------------------------------------------------------------------------
# Paths are made relative to the repository, so a mutant copy under build/
# hits the entries of the original tree when the top Makefile exports these.
CCACHE_BIN   := $(shell command -v ccache 2> /dev/null)
ifneq ($(CCACHE_BIN),)
export OBJCACHE         ?= ccache
export CCACHE_DIR       ?= $(abspath build/ccache)
export CCACHE_BASEDIR   ?= $(abspath .)
export CCACHE_NOHASHDIR ?= 1
endif

# ----------------------------------------------------------------------------
# Verilation and compile
# ----------------------------------------------------------------------------
# Verilator writes the C++ and a makefile, and the C++ is compiled by a
# sub-make. Under a parallel make the sub-make takes its jobs from the
# caller's job server, so the compile of both builds and of the tests share
# the machine. Run alone it uses DV_JOBS.
DV_SUBJOBS    = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(DV_JOBS))

# A verilation of the top takes several GiB, so each build holds its own
# lock and at most one verilation per build runs at a time. The C++ is
# grouped into 16 files, enough to fill the machine, because every file
# loads the whole model header and about 190 single files cost minutes more.
DV_LOCKS     ?= $(abspath $(DV_BUILD))/locks

DV_VFLAGS     = --cc --exe --main --timing --assert --verilate-jobs 2 --output-groups 16 \
                --x-assign unique --x-initial unique \
                -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD -Wno-MULTIDRIVEN \
                +incdir+rtl/include +incdir+dv/agents +incdir+dv/mem +incdir+dv/tb \
                +incdir+dv/tests \
                -CFLAGS -I$(abspath $(DV_MODEL)) \
                --top-module gk_tb_top
DV_OPT        = OPT_SLOW=-O0 OPT_FAST=-O1 OPT_GLOBAL=-O1

# Line, branch and cover-point counters. Every run writes its own data file
# for make coverage, so the tests are not run a second time for it. The
# testbench and the bound checkers are left out of the counters.
DV_COVERAGE  ?= 1
ifeq ($(DV_COVERAGE),1)
DV_VFLAGS    += --coverage-line --coverage-user dv/coverage/coverage.vlt
endif

DV_DESIGN_large = $(DV_RTL_LARGE)
DV_DESIGN_small = +define+GK_BUILD_SMALL $(DV_RTL_SMALL)

.PHONY: dv-build dv-build-large dv-build-small

dv-build: dv-build-large dv-build-small

dv-build-large: $(DV_BUILD)/large/Vgk_tb_top

dv-build-small: $(DV_BUILD)/small/Vgk_tb_top

$(DV_BUILD)/%/Vgk_tb_top: $(DV_TB_DEPS)
	@mkdir -p $(DV_BUILD)/$* $(DV_LOCKS)
	@flock $(DV_LOCKS)/verilate-$* \
	    $(VERILATOR) $(DV_VFLAGS) $(DV_DESIGN_$*) \
	    $(DV_TB_SRCS) $(DV_MODEL_SRCS) -Mdir $(DV_BUILD)/$* -o Vgk_tb_top > $(DV_BUILD)/$*.log 2>&1 \
	    || { tail -40 $(DV_BUILD)/$*.log; exit 1; }
	+@$(MAKE) -s -C $(DV_BUILD)/$* -f Vgk_tb_top.mk $(DV_SUBJOBS) $(DV_OPT) Vgk_tb_top \
	    >> $(DV_BUILD)/$*.log 2>&1 || { tail -40 $(DV_BUILD)/$*.log; exit 1; }
