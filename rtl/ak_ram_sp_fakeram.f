-f rtl/common.f
dv/models/fakeram7_2048x39.v
dv/models/fakeram7_256x256.v
