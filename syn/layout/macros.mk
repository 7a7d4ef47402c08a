# macros of the reduced layout build: the collars' SRAMs and register file, and the
# register files that hold the log
LAYOUT_MACROS := fakeram7_256x32 fakeram7_256x34 fakeram7_2048x39 fakeram7_128x64 \
  fakeregfile_128x64 fakeregfile_64x64
