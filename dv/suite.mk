# make test runs these targets; each unit's fragment defines its own
TESTS :=
-include dv/unit/mac/unit.mk
-include dv/unit/mac/half_unit.mk
-include dv/unit/exec/unit.mk
-include dv/unit/mem/unit.mk
-include dv/unit/mem/arb_lock.mk
-include dv/unit/ecc/unit.mk
-include dv/unit/mem/dma_ecc.mk
-include dv/unit/ram/unit.mk
-include dv/unit/fetch/unit.mk
-include dv/unit/ctrl/unit.mk
-include dv/unit/sys/unit.mk
-include dv/model/model.mk
-include dv/model/half_ref.mk
-include dv/model/half.mk
-include dv/tb/tb.mk
