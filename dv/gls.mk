# =============================================================================
# gls.mk : gate-level checks of the iq8 netlist
# =============================================================================

GLS_DIR      := $(abspath $(BUILD))/gls
GLS_SYN_DIR  := $(GLS_DIR)/synth
GLS_NETLIST  := $(GLS_SYN_DIR)/results/asap7/iq8/base/1_2_yosys.v
GLS_STAT     := $(GLS_SYN_DIR)/reports/asap7/iq8/base/synth_stat.txt
GLS_PLATFORM := $(FLOW_HOME)/platforms/asap7
GLS_STDCELL  := $(GLS_PLATFORM)/verilog/stdcell
GLS_MACROS   := $(sort $(wildcard dv/gls/macros/*.sv))
GLS_CASE     ?= dv/tests/cases/bringup.case
GLS_JOBS     ?= 2
IVERILOG     ?= iverilog
VVP          ?= vvp

GLS_RTL      := $(filter-out rtl/lps_iq64_top.sv,$(shell cat rtl/lps_iq64.f)) dv/gls/lps_gls_top.sv
GLS_TB_SRCS  := $(sort $(wildcard dv/tb/*.cpp)) \
                $(filter-out %/model_selftest.cpp,$(sort $(wildcard dv/model/*.cpp)))
GLS_TB_HDRS  := $(wildcard dv/tb/*.h dv/model/*.h) sw/lps_regs.h

# The flow is run with a clean make environment, because this make's own
# command-line variables would otherwise reach it through MAKEFLAGS.
gls_flow = cd $(GLS_SYN_DIR) && env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS TMPDIR=/tmp \
           make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(GLS_SYN_DIR)/config.mk \
           GLS_BASE_CONFIG=$(abspath syn/asap7.cfg) \
           SYN_TOP=lps_gls_top SYN_NAME=iq8 SYN_SDC=$(abspath syn/lps_asap7.sdc) \
           SYN_SOURCES="$(abspath $(GLS_RTL))"

.PHONY: gls gls-synth gls-reset gls-macros gls-xcheck gls-test gls-cases

gls: gls-macros gls-reset gls-xcheck gls-test gls-cases

# -----------------------------------------------------------------------------
# Netlist
# -----------------------------------------------------------------------------

gls-synth: $(GLS_NETLIST)

$(GLS_NETLIST): $(GLS_RTL) dv/gls/asap7.cfg syn/asap7.cfg syn/lps_asap7.sdc
	@test -n "$(FLOW_HOME)" || { echo "gls: FLOW_HOME is not set"; exit 1; }
	rm -rf $(GLS_SYN_DIR) && mkdir -p $(GLS_SYN_DIR)
	cp dv/gls/asap7.cfg $(GLS_SYN_DIR)/config.mk
	$(call gls_flow) synth > $(GLS_SYN_DIR)/flow.log 2>&1 || \
	  { tail -30 $(GLS_SYN_DIR)/flow.log; exit 1; }
	@python3 $(FLOW_HOME)/scripts/mem_dump.py \
	  $(GLS_SYN_DIR)/results/asap7/iq8/base/mem.json | sed -n '/^Summary/,$$p'
	@grep -E '^ +[0-9]+ +[0-9.E+-]+ +cells$$' $(GLS_STAT) | tail -1
	@grep -oE '^ *fake[a-z0-9]+_[0-9x]+ ' $@ | sort | uniq -c
	@grep -h 'Elapsed time' $(GLS_SYN_DIR)/logs/asap7/iq8/base/*.log

gls-reset: $(GLS_NETLIST)
	python3 dv/gls/check_reset_tree.py $<

# Verilator does not read the UDP tables of the cell library, so its cell
# models are written by Yosys from the liberty functions of the same libraries.
# The macro libraries are left out, because their cells have no function and
# the models of dv/gls/macros take their place.
$(GLS_DIR)/cells/asap7_cells.v: $(GLS_NETLIST)
	mkdir -p $(@D)
	$(call gls_flow) print-LIB_FILES | sed -n 's/^LIB_FILES: //p' | tr ' ' '\n' | \
	  grep -v '/fake[a-z0-9_]*\.lib$$' | grep . | tr '\n' ' ' > $(@D)/libs.txt
	@test -s $(@D)/libs.txt || { echo "gls: no liberty files"; exit 1; }
	$(YOSYS) -q -l $(@D)/yosys.log \
	  -p "read_liberty -ignore_miss_func $$(cat $(@D)/libs.txt); write_verilog -noattr $@"

# -----------------------------------------------------------------------------
# Macro models against the platform views
# -----------------------------------------------------------------------------

gls-macros:
	@test -n "$(FLOW_HOME)" || { echo "gls: FLOW_HOME is not set"; exit 1; }
	python3 dv/gls/check_macro_pins.py $(GLS_PLATFORM) $(filter dv/gls/macros/fake%,$(GLS_MACROS))

# -----------------------------------------------------------------------------
# X check in Icarus
# -----------------------------------------------------------------------------

$(GLS_DIR)/xcheck/xcheck.vvp: $(GLS_NETLIST) $(GLS_MACROS) dv/gls/lps_gls_xcheck_tb.sv
	mkdir -p $(@D)
	$(IVERILOG) -g2012 -o $@ -s lps_gls_xcheck_tb \
	  $(wildcard $(GLS_STDCELL)/*RVT*.v) $(GLS_STDCELL)/empty.v $(GLS_MACROS) \
	  $(GLS_NETLIST) dv/gls/lps_gls_xcheck_tb.sv > $(@D)/build.log 2>&1 || \
	  { tail -30 $(@D)/build.log; exit 1; }

gls-xcheck: $(GLS_DIR)/xcheck/xcheck.vvp
	$(VVP) -n $< > $(GLS_DIR)/xcheck/run.log 2>&1; echo "vvp exit $$?" >> $(GLS_DIR)/xcheck/run.log
	@grep '^xcheck:' $(GLS_DIR)/xcheck/run.log || true
	@grep -q '^xcheck: PASS' $(GLS_DIR)/xcheck/run.log && grep -q '^vvp exit 0$$' $(GLS_DIR)/xcheck/run.log

# -----------------------------------------------------------------------------
# Top-level case on the netlist
# -----------------------------------------------------------------------------

GLS_VFLAGS = --cc --exe --build -j $(GLS_JOBS) \
             --x-initial unique --x-assign unique --prefix Vtop -o Vtop \
             --output-split-cfuncs 5000 \
             -MAKEFLAGS OPT_FAST=-O1 \
             -CFLAGS "-std=c++17 -Wall -Wextra" \
             -CFLAGS "-I$(abspath dv/tb) -I$(abspath dv/model) -I$(abspath sw)" \
             -CFLAGS -DLPS_ENGINES=1 -CFLAGS -DLPS_PORTS=8 \
             -CFLAGS -DLPS_BUILD_NAME=\\\"iq8\\\"

$(GLS_DIR)/tb/Vtop: $(GLS_NETLIST) $(GLS_DIR)/cells/asap7_cells.v $(GLS_MACROS) dv/gls/lps_top.sv \
                    dv/tb/lps_test_top.sv $(GLS_TB_SRCS) $(GLS_TB_HDRS)
	mkdir -p $(@D)
	$(VERILATOR) $(GLS_VFLAGS) -Mdir $(@D) \
	  rtl/lps_pkg.sv dv/gls/lps_top.sv dv/tb/lps_test_top.sv \
	  $(GLS_DIR)/cells/asap7_cells.v $(GLS_MACROS) $(GLS_NETLIST) \
	  --top-module lps_test_top -GENGINES=1 \
	  $(abspath $(GLS_TB_SRCS)) > $(@D).log 2>&1 || { tail -50 $(@D).log; exit 1; }

gls-test: $(GLS_DIR)/tb/Vtop
	$(GLS_DIR)/tb/Vtop +verilator+rand+reset+2 +case=$(GLS_CASE) > $(GLS_DIR)/tb/run.log 2>&1; \
	  rc=$$?; tail -5 $(GLS_DIR)/tb/run.log; exit $$rc

# every iq8 case, run and reported as in test-top-iq8
gls-cases: $(GLS_DIR)/tb/Vtop
	@test -n "$(strip $(call top_cases,iq8))" || { echo "gls: no iq8 cases"; exit 1; }
	@rm -rf $(GLS_DIR)/log && mkdir -p $(GLS_DIR)/log
	@printf '%s\n' $(call top_cases,iq8) | grep . | xargs -P $(GLS_JOBS) -I CASE sh -c \
	  'log=$(GLS_DIR)/log/$$(basename CASE .case); \
	   timeout 1800 $(GLS_DIR)/tb/Vtop +verilator+rand+reset+2 +case=CASE > $$log.log 2>&1; echo $$? > $$log.rc'
	@dv/tb/report.sh gls-iq8 $(GLS_DIR)/log $(call top_cases,iq8)

# -----------------------------------------------------------------------------
# RAM wrappers on the macro models
# -----------------------------------------------------------------------------

.PHONY: test-unit-ram-macros
test-unit-ram-macros:
	mkdir -p $(BUILD)/unit/ram_macros
	$(VERILATOR) $(UNIT_VFLAGS) -DLPS_ASAP7_MACROS -Mdir $(BUILD)/unit/ram_macros -o ram_tb \
	  --top-module ram_tb dv/gls/lps_gls_macros.vlt $(GLS_MACROS) $(UNIT_RAM_SRCS)
	$(BUILD)/unit/ram_macros/ram_tb +verilator+rand+reset+2 +seed=1
	for model in $(basename $(notdir $(filter dv/gls/macros/fake%,$(GLS_MACROS)))); do \
	  $(VERILATOR) --lint-only -Wall --top-module $$model $(GLS_MACROS) || exit 1; \
	done

TEST_TARGETS += test-unit-ram-macros
