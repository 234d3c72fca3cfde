# Stock flow settings for sfu_aoa on ASAP7, which has no macros

SFU_TOP := sfu_aoa
SFU_FILE_LIST := rtl/aoa.f
SFU_MACROS := 0

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
