# Synthesis and timing on ASAP7, unit by unit

SYN_DIR := $(CURDIR)/build/syn
# The crossbar is timed as one bank column and one CU row, and the L2 bank
# instance by instance, because neither fits whole in the memory we have.
SYN_BANK_PARTS := u_tag_stage u_decide u_row_stage u_exec_stage u_data u_mshr u_detector \
	u_walk u_tags u_rsp_queue u_wb_queue u_walk_turn
SYN_UNITS ?= rz_ctrl rz_mem_port rz_l1 rz_xbar_req_bank rz_xbar_rsp_cu \
	$(addprefix rz_l2_bank.,$(SYN_BANK_PARTS))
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
