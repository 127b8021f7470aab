# EVM at the output port in capture mode, short packets in make test and whole ones outside

EVM_JOBS ?=
EVM_FLAGS := $(if $(EVM_JOBS),--jobs $(EVM_JOBS))

.PHONY: test-evm evm-full evm-model test-track test-channel evm-study slip-study evm-cases path-sweep sync-echo-study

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

# The closed-form transmitter and the exact channel against the sampled packet
test-channel:
	python3 dv/evm/test_channel.py

# Where the model's EVM floor comes from: the resampler against the closed-form channel,
# and every EVM case under both channels at slip limits of 1/2 and 5/8
evm-study:
	python3 dv/evm/channel_study.py --resampler
	python3 dv/evm/channel_study.py

# Wrong window moves at 5 dB SNR over 1,024-symbol packets, former and filtered slip rule
slip-study:
	mkdir -p $(BUILD_ROOT)
	set -o pipefail; python3 dv/evm/slip_study.py | tee $(BUILD_ROOT)/slip_study.log

# The SF, M and spread matrix of EVM cases, written from the specification's served spreads
evm-cases:
	python3 dv/evm/gen_evm_cases.py

# False paths of the model's earliest-path map over one bin of a single path, outside CI,
# where test-peak and test-evm sweep the fraction
path-sweep:
	python3 dv/evm/path_sweep.py

# Packets over the reported two-path channel, near-equal paths, weak single echoes, and
# paths of 0.5 to 0.8 after or before 1.0 at each M. SYNC_ECHO_FLAGS sets the counts and --jobs.
SYNC_ECHO_FLAGS ?=

sync-echo-study:
	mkdir -p $(BUILD_ROOT)
	set -o pipefail; python3 dv/evm/sync_echo_study.py $(SYNC_ECHO_FLAGS) | tee $(BUILD_ROOT)/sync_echo_study.log
