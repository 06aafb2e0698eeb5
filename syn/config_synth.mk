# Besra-NPU full size build (16 lanes by 64 streams), synthesis and timing only
export DESIGN_NICKNAME = bnp_full
export VERILOG_DEFINES = -DBNP_ASAP7_MACROS

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
