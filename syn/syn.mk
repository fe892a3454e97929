# Synthesis and timing on ASAP7, unit by unit

SYN_DIR := $(CURDIR)/build/syn
SYN_UNITS := rz_l1 rz_xbar rz_l2_bank rz_mem_port rz_ctrl
SYN_TIMEOUT ?= 1200

.PHONY: synth

$(SYN_DIR)/%/done: FORCE
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@begin=$$(date +%s); \
	if timeout $(SYN_TIMEOUT) $(CURDIR)/syn/synth.sh $* $(@D) > $(@D)/run.log 2>&1; then \
	  echo "$$(( $$(date +%s) - begin ))" > $@; \
	else \
	  echo "synth $* did not finish (see $(@D)/run.log)"; \
	fi

synth: $(foreach u,$(SYN_UNITS),$(SYN_DIR)/$(u)/done)
	@$(CURDIR)/syn/report.sh $(SYN_DIR) $(SYN_UNITS)
