rtl/common/tech/asap7/ehn_asap7_fakeram_model.v
rtl/common/tech/asap7/ehn_asap7_fakeregfile_model.v
rtl/common/tech/asap7/fakeram7_64x21.v
rtl/common/tech/asap7/fakeram7_64x25.v
rtl/common/tech/asap7/fakeram7_64x28.v
rtl/common/tech/asap7/fakeram7_64x256.v
rtl/common/tech/asap7/fakeram7_128x64.v
rtl/common/tech/asap7/fakeram7_256x32.v
rtl/common/tech/asap7/fakeram7_256x34.v
rtl/common/tech/asap7/fakeram7_256x256.v
rtl/common/tech/asap7/fakeram7_2048x39.v
rtl/common/tech/asap7/fakeram_32x46.v
rtl/common/tech/asap7/fakeram_64x20.v
rtl/common/tech/asap7/fakeram_64x22.v
rtl/common/tech/asap7/fakeram_256x64.v
rtl/common/tech/asap7/fakeram_256x128.v
rtl/common/tech/asap7/fakeram_512x8.v
rtl/common/tech/asap7/fakeregfile_32x46.v
rtl/common/tech/asap7/fakeregfile_64x64.v
rtl/common/tech/asap7/fakeregfile_128x64.v
