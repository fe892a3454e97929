# Synthesis and timing on ASAP7, unit by unit

SYN_DIR := $(CURDIR)/build/syn
SYN_UNITS ?= rz_ctrl rz_mem_port rz_l1 rz_l2_bank rz_xbar
SYN_TIMEOUT ?= 3000
SYN_JOBS ?= 2

# Modules synthesized in runs of their own and linked into their unit
SYN_PARTS_rz_l1 := rz_l1_array rz_l1_miss rz_l1_issue rz_l1_wcb rz_l1_front rz_l1_respond \
	rz_l1_sequencer rz_l1_fill rz_l1_drain
SYN_PARTS_rz_l2_bank := rz_l2_tag_stage rz_l2_decide rz_l2_row_stage rz_l2_exec_stage rz_l2_data \
	rz_l2_mshr rz_scope_detector rz_l2_walk rz_l2_tags rz_l2_rsp_queue rz_l2_wb_queue \
	rz_l2_walk_turn
SYN_PARTS_rz_xbar := rz_xbar_req_bank rz_xbar_rsp_cu

# The data array's write-retire buffer takes over 4 GB in Yosys
SYN_BIG_PARTS_rz_l2_bank := rz_l2_data

# Yosys runs stay under 4 GB and run beside others. OpenROAD runs of the
# large units take up to 14 GB, one at a time on the machine.
SYN_SMALL_UNITS := rz_ctrl rz_mem_port rz_l1

.PHONY: synth

synth:
	@for unit in $(SYN_UNITS); do \
	  out=$(SYN_DIR)/$$unit; \
	  rm -rf $$out; \
	  mkdir -p $$out; \
	  case " $(SYN_SMALL_UNITS) " in \
	    *" $$unit "*) cap=4; lock= ;; \
	    *) cap=14; lock=/tmp/rz-big.lock ;; \
	  esac; \
	  parts=; \
	  big=; \
	  case $$unit in \
	    rz_l1) parts="$(SYN_PARTS_rz_l1)" ;; \
	    rz_l2_bank) parts="$(SYN_PARTS_rz_l2_bank)"; big="$(SYN_BIG_PARTS_rz_l2_bank)" ;; \
	    rz_xbar) parts="$(SYN_PARTS_rz_xbar)" ;; \
	  esac; \
	  if SYN_BIG_PARTS="$$big" SYN_JOBS=$(SYN_JOBS) SYN_OPENROAD_GB=$$cap SYN_BIG_LOCK=$$lock SYN_TIMEOUT=$(SYN_TIMEOUT) $(CURDIR)/syn/synth.sh $$unit $$out $$parts \
	      > $$out/run.log 2>&1; then \
	    touch $$out/done; \
	  else \
	    echo "synth $$unit did not finish (see $$out/run.log)"; \
	  fi; \
	done
	@$(CURDIR)/syn/report.sh $(SYN_DIR) $(SYN_UNITS)
