+define+RD2D_PROTO_STACKS2
-f dv/unit/proto_cases/tb_proto_cases.f
