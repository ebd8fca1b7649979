# Full-size synthesis of one unit

include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

export CORE_UTILIZATION = 40
