# data-memory code: scrub-side cases and the release figures with the code on

TB_SV += $(TB_DIR)/smg_tb_cases_scrub.sv dv/coverage/smg_cover_points_scrub.sv
TB_C += dv/tests/cases/smg_cases_scrub.c

SCRUB_CASES := ecc_patrol_fir ecc_repair_race ecc_init_dma ecc_init_repair ecc_reset_repair \
  ecc_reset_sweep
# in the coverage runs of the whole core too
TB_CASES += $(SCRUB_CASES)
SCRUB_FIGURES := tb-fir-fp32-ecc tb-fir-q15-ecc tb-fir-dma-ecc \
  $(addprefix tb-case-,$(addsuffix _ecc,dma_stream dma_limit dma_word irq_latency mispredict))

TESTS += $(addprefix tb-case-,$(SCRUB_CASES)) $(SCRUB_FIGURES)
.PHONY: $(addprefix tb-case-,$(SCRUB_CASES)) $(SCRUB_FIGURES)

$(addprefix tb-case-,$(SCRUB_CASES)): tb-case-%:
	$(call tb_run,full,case_$*,1)

# the same runs, measurements and limits as the targets without -ecc or _ecc
tb-fir-fp32-ecc tb-fir-q15-ecc: tb-fir-%-ecc:
	@mkdir -p $(TB_BUILD)
	$(call tb_run,full,fir_$*,1,+ecc_figures +fir_dump=$(TB_BUILD)/fir_$*_ecc_core.txt)
	$(PYTHON) dv/model/tests/check_fir.py $(TB_BUILD)/fir_$*_ecc_core.txt

tb-fir-dma-ecc:
	$(call tb_run,full,fir_fp32_dma,1,+ecc_figures)
	$(call tb_run,full,fir_q15_dma,1,+ecc_figures)

$(addprefix tb-case-,$(addsuffix _ecc,dma_stream dma_limit dma_word irq_latency mispredict)): tb-case-%_ecc:
	$(call tb_run,full,case_$*,1,+ecc_figures)
