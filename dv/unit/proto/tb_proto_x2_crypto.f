+define+RD2D_PROTO_CRYPTO
+define+RD2D_PROTO_STACKS2
-f dv/unit/proto/tb_proto.f
