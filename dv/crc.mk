# =============================================================================
# crc.mk : CRC-16 function unit test
# =============================================================================

CRC_DIR := $(BUILD)/unit/crc

.PHONY: test-unit-crc
TEST_TARGETS += test-unit-crc

test-unit-crc:
	mkdir -p $(CRC_DIR)
	$(VERILATOR) --binary --assert -j $(JOBS) --Mdir $(CRC_DIR) \
	  --top-module tb_crc -CFLAGS -O2 rtl/lps_pkg.sv dv/unit/crc/tb_crc.sv \
	  dv/unit/crc/crc_ref.cpp -o tb_crc > $(CRC_DIR).log 2>&1 || { cat $(CRC_DIR).log; exit 1; }
	$(CRC_DIR)/tb_crc +verilator+seed+1
