# Synthesis and timing on ASAP7, unit by unit

SYN_DIR := $(CURDIR)/build/syn
SYN_UNITS ?= rz_ctrl rz_mem_port rz_l1 rz_l2_bank rz_xbar
SYN_TIMEOUT ?= 3000
SYN_JOBS ?= 2

# Yosys runs stay under 4 GB and run beside others. OpenROAD runs of the
# large units take more, one at a time on the machine under the lock. The
# crossbar is timed in three runs (a bank column, a CU row and the glue), so
# it gets more time.
SYN_LOCK := /tmp/rz-big.lock
SYN_TIMEOUT_rz_xbar ?= 6000

.PHONY: synth synth-report

synth:
	@for unit in $(SYN_UNITS); do \
	  out=$(SYN_DIR)/$$unit; \
	  rm -rf $$out; \
	  mkdir -p $$out; \
	  case $$unit in \
	    rz_ctrl|rz_mem_port|rz_l1) cap=4; lock=; limit=$(SYN_TIMEOUT) ;; \
	    rz_xbar) cap=8; lock=$(SYN_LOCK); limit=$(SYN_TIMEOUT_rz_xbar) ;; \
	    *) cap=14; lock=$(SYN_LOCK); limit=$(SYN_TIMEOUT) ;; \
	  esac; \
	  if SYN_JOBS=$(SYN_JOBS) SYN_OPENROAD_GB=$$cap SYN_BIG_LOCK=$$lock SYN_TIMEOUT=$$limit \
	      $(CURDIR)/syn/synth.sh $$unit $$out > $$out/run.log 2>&1; then \
	    touch $$out/done; \
	  else \
	    echo "synth $$unit did not finish (see $$out/run.log)"; \
	  fi; \
	done
	@$(CURDIR)/syn/report.sh $(SYN_DIR) $(SYN_UNITS)

synth-report:
	@$(CURDIR)/syn/report.sh $(SYN_DIR) $(SYN_UNITS)
