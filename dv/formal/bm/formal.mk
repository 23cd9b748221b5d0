# Free list at 16 cells: no cell duplicated or lost, bounded to 16 steps
.PHONY: formal-bm

formal: formal-bm

formal-bm:
	@echo "formal: bm free list, 16 cells, bmc depth 16"
	cd dv/formal/bm && TMPDIR=/tmp sby -f -d $(abspath $(BUILD_DIR))/formal/bm wts_bm_free.sby bmc
	@echo "formal: bm free list holds to depth 16"
