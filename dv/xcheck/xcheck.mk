# Cross-check of single-stage translations against the RISC-V system emulator.
# Not part of make test. SIM_CMD comes from tools/tools.mk.
XCHECK_DIR     = $(or $(BUILD_DIR),build)/xcheck
XCHECK_CASE   ?= dv/tests/cases/xcheck/sv48_tables.txt dv/tests/cases/xcheck/sv39_tables.txt
XCHECK_CC     ?= riscv64-unknown-elf-gcc
XCHECK_EMU    ?= qemu-system-riscv64
XCHECK_CFLAGS := -march=rv64gc -mabi=lp64d -mcmodel=medany -nostdlib -static \
                 -ffreestanding -fno-tree-loop-distribute-patterns -O2 -Wall -Wextra
# Hardware A/D update, Svnapot and Svpbmt are off, as in release 1 of the cluster
XCHECK_CPU    := rv64,svadu=off,svade=on,svnapot=off,svpbmt=off
XCHECK_SRC    := dv/xcheck/crt.S dv/xcheck/xcheck.c dv/xcheck/link.ld

.PHONY: xcheck xcheck-tools

xcheck-tools:
	@if ! command -v $(XCHECK_CC) >/dev/null || ! command -v $(XCHECK_EMU) >/dev/null; then \
	  echo "xcheck: installing gcc-riscv64-unknown-elf and qemu-system-riscv"; \
	  { apt-get update && apt-get install -y gcc-riscv64-unknown-elf qemu-system-riscv; } >/dev/null || \
	    { echo "xcheck: FAILED, cannot install the RISC-V compiler and emulator"; exit 1; }; \
	fi
	@command -v $(XCHECK_CC) >/dev/null && command -v $(XCHECK_EMU) >/dev/null || \
	  { echo "xcheck: FAILED, $(XCHECK_CC) or $(XCHECK_EMU) is missing"; exit 1; }

xcheck: xcheck-tools
	@test -n "$(SIM_CMD)" || { echo "xcheck: FAILED, SIM_CMD is not set"; exit 1; }
	rm -rf $(XCHECK_DIR)
	mkdir -p $(XCHECK_DIR)
	python3 dv/xcheck/xcheck_gen.py $(XCHECK_CASE) $(XCHECK_DIR)
	$(XCHECK_CC) $(XCHECK_CFLAGS) -I$(XCHECK_DIR) -T dv/xcheck/link.ld \
	  dv/xcheck/crt.S dv/xcheck/xcheck.c -o $(XCHECK_DIR)/xcheck.elf
	timeout 60 $(XCHECK_EMU) -machine virt -cpu $(XCHECK_CPU) -m 128M -bios none \
	  -nographic -kernel $(XCHECK_DIR)/xcheck.elf </dev/null >$(XCHECK_DIR)/emulator.log 2>&1 || \
	  { echo "xcheck: FAILED, the emulator run did not finish (see $(XCHECK_DIR)/emulator.log)"; exit 1; }
	tr -d '\r' <$(XCHECK_DIR)/emulator.log | grep '^X ' >$(XCHECK_DIR)/expected.txt || true
	@grep -qx 'X DONE' $(XCHECK_DIR)/expected.txt || \
	  { echo "xcheck: FAILED, the program did not finish every access"; exit 1; }
	$(SIM_CMD) -f dv/xcheck/tb.f --top tb_xcheck --seed 1 +XCHECK_DIR=$(XCHECK_DIR) \
	  >$(XCHECK_DIR)/sim.log 2>&1; rc=$$?; \
	  grep -E 'MISMATCH|xcheck: [0-9]|lane|compared' $(XCHECK_DIR)/sim.log; \
	  if [ $$rc -ne 0 ] || ! tail -n 5 $(XCHECK_DIR)/sim.log | grep -q '^TEST PASSED'; then \
	    echo "xcheck: FAILED (see $(XCHECK_DIR)/sim.log)"; exit 1; \
	  fi
	@echo "xcheck: every translation and fault cause matches"
