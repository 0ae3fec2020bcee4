rtl/models/fakeram7_2048x39.v
rtl/models/fakeregfile_64x64.v
