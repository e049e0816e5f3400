+define+SMB_ASAP7_MACROS
dv/models/fakeregfile_32x46.v
dv/models/fakeregfile_64x64.v
dv/models/fakeregfile_128x64.v
