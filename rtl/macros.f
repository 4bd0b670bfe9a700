rtl/common/fakeregfile_32x46.v
rtl/common/fakeregfile_64x64.v
rtl/common/fakeregfile_128x64.v
