rtl/macros/fakeram7_2048x39.v
rtl/macros/fakeregfile_128x64.v
