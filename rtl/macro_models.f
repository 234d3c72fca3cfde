+define+SFU_ASAP7_MACROS
rtl/common/macro_models/fakeregfile_64x64.v
rtl/common/macro_models/fakeregfile_128x64.v
rtl/common/macro_models/fakeram7_256x256.v
