# EVM at the output port in capture mode, short packets in make test and whole ones outside

EVM_JOBS ?=
EVM_FLAGS := $(if $(EVM_JOBS),--jobs $(EVM_JOBS))

.PHONY: test-evm evm-full evm-model test-track

test-evm:
	python3 dv/evm/run_evm.py $(EVM_FLAGS)

evm-full:
	python3 dv/evm/run_evm.py --full $(EVM_FLAGS)

# The model's EVM of the whole packets, with and without the parts that are not built
evm-model:
	python3 dv/evm/run_evm.py --full --model

# The model's pilot tracking against a fixed-point rendering of the specification
test-track:
	python3 dv/evm/test_track.py
