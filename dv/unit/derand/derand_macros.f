-f dv/unit/derand/derand.f
dv/models/fakeram7_256x256.v
dv/models/fakeregfile_128x64.v
