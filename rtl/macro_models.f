rtl/common/macro/fakeregfile_128x64.sv
