-f dv/unit/derand/derand_ecr_stall.f
dv/models/fakeregfile_128x64.v
dv/models/fakeram7_256x256.v
