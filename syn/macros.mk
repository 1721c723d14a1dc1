# RAM macros that the RAM wrappers instantiate, shared by synthesis and the flow
CSW_MACROS := \
  fakeram7_128x64 \
  fakeram7_2048x39 \
  fakeram7_256x256 \
  fakeram7_256x32 \
  fakeram7_64x256 \
  fakeregfile_128x64 \
  fakeregfile_32x46 \
  fakeregfile_64x64
