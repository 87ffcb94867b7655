+define+TGR_ASAP7
syn/models/fakeram_256x64.v
syn/models/fakeregfile_128x64.v
-f dv/prim/tb_prim.f
