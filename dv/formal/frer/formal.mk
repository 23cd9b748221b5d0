# Vector recovery at history 4 with 4-bit numbers: no number delivered twice
.PHONY: formal-frer

formal: formal-frer

formal-frer:
	@echo "formal: frer vector recovery, history 4, 4-bit sequence numbers, unbounded"
	cd dv/formal/frer && TMPDIR=/tmp sby -f -d $(abspath $(BUILD_DIR))/formal/frer wts_frer_rcv.sby prove
	@echo "formal: frer vector recovery proved"
