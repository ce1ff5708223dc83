# Block flow configuration with ath_ingest and ath_dispatch kept as modules too (GATE_KEEP=1)
include $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../../syn/config.mk)

export SYNTH_KEEP_MODULES += ath_ingest$$ath_rsu.u_ingest ath_dispatch$$ath_rsu.u_dispatch
