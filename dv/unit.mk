# =============================================================================
# unit.mk : unit testbenches
# =============================================================================

UNIT_VFLAGS := --binary --assert --timing -Wall \
               --x-initial unique --x-assign unique -j $(JOBS)

# -----------------------------------------------------------------------------
# RAM wrappers
# -----------------------------------------------------------------------------

UNIT_RAM_SRCS := rtl/lps_ram_1r1w.sv rtl/lps_ram_1rw.sv dv/unit/ram/ram_tb.sv

.PHONY: test-unit-ram
test-unit-ram:
	mkdir -p $(BUILD)/unit/ram
	$(VERILATOR) $(UNIT_VFLAGS) -Mdir $(BUILD)/unit/ram -o ram_tb \
	  --top-module ram_tb $(UNIT_RAM_SRCS)
	$(BUILD)/unit/ram/ram_tb +verilator+rand+reset+2 +seed=1

TEST_TARGETS += test-unit-ram
