rtl/macro_models/alb_macro_model_1p.v
rtl/macro_models/alb_macro_model_1r1w.v
rtl/macro_models/fakeram7_64x21.v
rtl/macro_models/fakeram7_64x25.v
rtl/macro_models/fakeram7_64x28.v
rtl/macro_models/fakeram7_64x256.v
rtl/macro_models/fakeram7_128x64.v
rtl/macro_models/fakeram7_256x32.v
rtl/macro_models/fakeram7_256x34.v
rtl/macro_models/fakeram7_256x256.v
rtl/macro_models/fakeram7_2048x39.v
rtl/macro_models/fakeram_32x46.v
rtl/macro_models/fakeram_64x20.v
rtl/macro_models/fakeram_64x22.v
rtl/macro_models/fakeram_256x64.v
rtl/macro_models/fakeram_256x128.v
rtl/macro_models/fakeram_512x8.v
rtl/macro_models/fakeregfile_32x46.v
rtl/macro_models/fakeregfile_64x64.v
rtl/macro_models/fakeregfile_128x64.v
