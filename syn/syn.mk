# Synthesis and timing on ASAP7, unit by unit

SYN_DIR := $(CURDIR)/build/syn
SYN_UNITS ?= rz_ctrl rz_mem_port rz_l1 rz_xbar_req_bank rz_xbar_rsp_cu rz_l2_bank
SYN_TIMEOUT ?= 1200

.PHONY: synth

# Units run one after the other, because each one takes up to a few GB
synth:
	@for unit in $(SYN_UNITS); do \
	  out=$(SYN_DIR)/$$unit; \
	  rm -rf $$out; \
	  mkdir -p $$out; \
	  begin=$$(date +%s); \
	  if timeout $(SYN_TIMEOUT) $(CURDIR)/syn/synth.sh $$unit $$out > $$out/run.log 2>&1; then \
	    echo "$$(( $$(date +%s) - begin ))" > $$out/done; \
	  else \
	    echo "synth $$unit did not finish (see $$out/run.log)"; \
	  fi; \
	done
	@$(CURDIR)/syn/report.sh $(SYN_DIR) $(SYN_UNITS)
