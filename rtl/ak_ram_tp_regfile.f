-f rtl/common.f
dv/models/fakeregfile_64x64.v
