# -----------------------------------------------------------------------------
# unit.mk
# Proofs of FIFO, read routing, job queues, clock gate and mutant equivalence
# -----------------------------------------------------------------------------

FORMAL_BUILD := $(BUILD)/formal

.PHONY: formal formal-%

# Every proof runs, then the target fails if any one did not pass
formal:
	@command -v sby > /dev/null || { echo "FAIL formal: sby missing"; exit 1; }
	python3 dv/formal/pav_formal_run.py dv/formal $(FORMAL_BUILD)

formal-%:
	@command -v sby > /dev/null || { echo "FAIL formal: sby missing"; exit 1; }
	python3 dv/formal/pav_formal_run.py dv/formal $(FORMAL_BUILD) --only $*

.PHONY: prove-m30 prove-m35 prove-m37 prove-m47 prove-m71 prove-m78 prove-m81 prove-m83 prove-m89 \
        prove-m95 prove-m102 prove-m248 prove-m15 prove-m04

# Mutant M30 against the record path, unbounded by k-induction
prove-m30:
	bash dv/formal/prove_m30.sh

# Mutant M47 against the CABAC interval and resolution stages, unbounded by
# k-induction
prove-m47:
	bash dv/formal/prove_m47.sh

# Mutant M35 against the predictor median of the fractional search package
prove-m35:
	bash dv/formal/prove_m35.sh

# Mutant M37 against the candidate selection of the fractional search, every
# partition by k-induction, with the row counter in the partition that loads
# the row sums
prove-m37:
	bash dv/formal/prove_eqy.sh --nomatch row_sums --merge '/^(row|row_active|bits_satd)$$/' M37 \
	  pav_fme_select rtl/pav_pkg.sv rtl/fme/pav_fme_pkg.sv rtl/fme/pav_fme_select.sv

# Rate control sources of the partitioned proofs
PROVE_RC_FILES := rtl/pav_pkg.sv rtl/rc/pav_rc_pkg.sv rtl/rc/pav_rc_mul.sv rtl/rc/pav_rc_div.sv rtl/rc/pav_rc_limit.sv \
                  rtl/lib/pav_fifo.sv
PROVE_RAM_FILES := rtl/lib/pav_ram_sp.sv rtl/lib/pav_ram_sp_macro.sv \
                   rtl/lib/sram_models/pav_sram_1p_model.sv \
                   rtl/lib/sram_models/RM_IHPSG13_1P_256x32_c2_bm_bist.sv

# Mutant M83 against the macroblock QP stage, every partition by k-induction
prove-m83:
	bash dv/formal/prove_eqy.sh M83 pav_rc_mb $(PROVE_RC_FILES) rtl/rc/pav_rc_mb.sv

# Mutant M89 against the frame stage with its history, every partition by
# k-induction
prove-m89:
	bash dv/formal/prove_eqy.sh M89 pav_rc_frame $(PROVE_RC_FILES) $(PROVE_RAM_FILES) \
	  rtl/rc/pav_rc_history.sv rtl/rc/pav_rc_frame.sv

# Mutant M71 against the intra 4x4 search, every partition by k-induction,
# with its unchanged mode and reconstruction stages as black boxes
prove-m71:
	bash dv/formal/prove_eqy.sh --memory-map --blackbox pav_intra4_mode --blackbox pav_intra4_recon \
	  M71 pav_intra4 rtl/pav_pkg.sv rtl/intra/pav_intra_pkg.sv rtl/intra/pav_intra4_mode.sv \
	  rtl/intra/pav_intra4_recon.sv rtl/intra/pav_intra4.sv

# Mutant M78 against the intra 4x4 mode buffer, every partition by
# k-induction
prove-m78:
	bash dv/formal/prove_eqy.sh --memory-map M78 pav_tq_modes_flat rtl/pav_pkg.sv \
	  rtl/if/pav_mode_rd_if.sv $(PROVE_RAM_FILES) rtl/tq/pav_tq_modes.sv dv/formal/pav_tq_modes_flat.sv

# Mutant M81 against the mode decision stage under the abort gap, unbounded
# by k-induction
prove-m81:
	bash dv/formal/prove_m81.sh

# Mutant M102 against the quantizer, every partition by k-induction
prove-m102:
	bash dv/formal/prove_eqy.sh --memory-map M102 pav_tq_quant rtl/pav_pkg.sv rtl/tq/pav_tq_pkg.sv \
	  rtl/tq/pav_tq_quant.sv

# Mutant M95 against the entropy coder's element path, unbounded by
# k-induction
prove-m95:
	bash dv/formal/prove_m95.sh

# Mutant M248 against the bit packer, every partition by k-induction
prove-m248:
	bash dv/formal/prove_eqy.sh M248 pav_ec_pack rtl/pav_pkg.sv rtl/ec/pav_ec_pkg.sv rtl/ec/pav_ec_pack.sv

# Mutant M15 against the macroblock decision, every partition by k-induction,
# with its unchanged cost stage as a black box
prove-m15:
	bash dv/formal/prove_eqy.sh --blackbox pav_md_cost M15 pav_md_decide rtl/pav_pkg.sv \
	  rtl/md/pav_md_pkg.sv rtl/md/pav_md_cost.sv rtl/md/pav_md_decide.sv

# Mutant M04 against the read engine, unbounded by k-induction
prove-m04:
	bash dv/formal/prove_m04.sh
