# RAM macros behind the wrapper

CK_MACROS := fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 fakeram7_256x32 fakeram7_128x64 fakeram_256x64
