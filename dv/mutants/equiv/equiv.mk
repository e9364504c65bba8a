# =============================================================================
# equiv.mk : equivalence proofs of surviving mutants
# =============================================================================
# Included from the top Makefile. make mutant-equiv passes only when every
# proof task of every listed mutant ends with PASS.

SBY ?= sby

EQUIV_DIR     := $(BUILD)/equiv
EQUIV_TABLE   := dv/mutants/mutants.tsv
EQUIV_AWK     := dv/mutants/equiv/apply_mutant.awk
EQUIV_MUTANTS := M56

.PHONY: mutant-equiv $(addprefix mutant-equiv-,$(EQUIV_MUTANTS))

mutant-equiv: $(addprefix mutant-equiv-,$(EQUIV_MUTANTS))
	@echo "mutant-equiv: proved $(EQUIV_MUTANTS)"

# -----------------------------------------------------------------------------
# Mutant copies
# -----------------------------------------------------------------------------
# Each copy is written from its table row
$(EQUIV_DIR)/%/mutant.v: $(EQUIV_TABLE) $(EQUIV_AWK) $(wildcard rtl/*/*.v)
	@mkdir -p $(@D)
	@row="$$(awk -F '\t' '$$1 == "$*"' $(EQUIV_TABLE))"; \
	  test -n "$${row}" || { echo "error: $* is not in $(EQUIV_TABLE)" >&2; exit 1; }; \
	  IFS=$$'\t' read -r id unit file line kind old new target <<< "$${row}"; \
	  MUTANT_OLD="$${old}" MUTANT_NEW="$${new}" awk -v line="$${line}" \
	    -v module="$$(basename "$${file}" .v)" -f $(EQUIV_AWK) "$${file}" > $@.tmp; \
	  mv $@.tmp $@; \
	  echo "$*: $${file}:$${line} $${old} -> $${new}"

# -----------------------------------------------------------------------------
# Proofs
# -----------------------------------------------------------------------------
# equiv_task: mutant, task
define equiv_task
	@rm -rf $(EQUIV_DIR)/$(1)/$(2)
	@start=$$(date +%s); status=0; \
	  MUTANT_SOURCE=$(abspath $(EQUIV_DIR)/$(1)/mutant.v) \
	    $(SBY) -f -d $(EQUIV_DIR)/$(1)/$(2) dv/mutants/equiv/$(1).sby $(2) \
	    > $(EQUIV_DIR)/$(1)/$(2).log 2>&1 || status=$$?; \
	  grep -E "summary: (engine|successful|  reached|  failed)" $(EQUIV_DIR)/$(1)/$(2).log | cut -d] -f2-; \
	  echo "mutant-equiv $(1) $(2): $$(cat $(EQUIV_DIR)/$(1)/$(2)/status 2>/dev/null || echo ERROR)" \
	    "in $$(( $$(date +%s) - start )) s"; \
	  test $$status -eq 0 && grep -q "^PASS" $(EQUIV_DIR)/$(1)/$(2)/status

endef

mutant-equiv-M56: $(EQUIV_DIR)/M56/mutant.v dv/mutants/equiv/M56.sby \
                  dv/mutants/equiv/sre_tcpm_event_miter.sv
	@$(call need,$(SBY))
	$(call equiv_task,M56,prove)
	$(call equiv_task,M56,cover)
