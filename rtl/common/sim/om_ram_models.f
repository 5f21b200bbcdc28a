rtl/common/sim/om_fakeram_model.v
rtl/common/sim/om_fakeregfile_model.v
rtl/common/sim/fakeram7_256x256.v
rtl/common/sim/fakeram7_256x32.v
rtl/common/sim/fakeram7_2048x39.v
rtl/common/sim/fakeram7_64x256.v
rtl/common/sim/fakeram7_128x64.v
rtl/common/sim/fakeregfile_128x64.v
rtl/common/sim/fakeregfile_64x64.v
rtl/common/sim/fakeregfile_32x46.v
