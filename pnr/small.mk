# Small build: four channels, fault log in flops
export PNR_BUILD ?= small
include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))common.mk

export CORE_UTILIZATION = 40
