# Besra-NPU full size build (16 lanes by 64 streams), synthesis and timing only
export DESIGN_NICKNAME = bnp_full
export VERILOG_DEFINES = -DBNP_ASAP7_MACROS

# Map each unit on its own. The flat design did not get through ABC in an hour.
export SYNTH_HIERARCHICAL = 1

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
