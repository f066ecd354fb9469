+define+RD2D_PROTO_CRYPTO
-f dv/unit/proto/tb_proto.f
