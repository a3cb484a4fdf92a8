# random programs with the data cache: EN and INV by MTS, both ports on lines of a few sets, device
# accesses and bus errors, with the AXI memory changing its latency and backpressure during the run

DCACHE_RANDOM := tb-random-dcache tb-random-dcache-b4 tb-random-dcache-nodcache
DCACHE_SAME := tb-b4-same-random_dcache_compat tb-b4-same-random_dcache_irq_compat

# the longest targets of make test, so they start first
TESTS := $(DCACHE_RANDOM) $(DCACHE_SAME) $(TESTS)
.PHONY: $(DCACHE_RANDOM) $(DCACHE_SAME)

tb-random-dcache:
	$(call tb_run,full,random_dcache,31,+axi_vary)
	$(call tb_run,full,random_dcache_irq,32,+axi_vary)
	$(call tb_run,full,random_dcache_long,33,+axi_vary)

tb-random-dcache-b4:
	$(call tb_run,b4,random_dcache,34,+axi_vary)
	$(call tb_run,b4,random_dcache_irq,35,+axi_vary)

# the build without the cache runs the same kind of program, which then keeps one external access a line
tb-random-dcache-nodcache:
	$(call tb_run,nodcache,random_dcache,31,+axi_vary)
	$(call tb_run,nodcache,random_dcache_irq,32,+axi_vary)

# cycle counts and results of one program on the two-block and four-block builds
tb-b4-same-random_dcache_compat:
	$(call b4_same,random_dcache_compat,36,+axi_vary)

tb-b4-same-random_dcache_irq_compat:
	$(call b4_same,random_dcache_irq_compat,37,+axi_vary)
