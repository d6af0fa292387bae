# ONNXRUNTIME CHECKS OF THE REFERENCE MODEL
$(eval $(call BZ_ONNX_TEST,onnx_conv_modes,dv/onnx/check_conv.py --cases \
	dv/tests/cases/conv_strided.json dv/tests/cases/conv_large.json \
	dv/tests/cases/conv_pointwise.json dv/tests/cases/dwconv.json dv/tests/cases/conv_w4.json \
	dv/tests/cases/conv_directed.json))
$(eval $(call BZ_ONNX_TEST,onnx_post,dv/onnx/check_post.py \
	--pool dv/tests/cases/pool_shapes.json --residual dv/tests/cases/residual_shapes.json))
$(eval $(call BZ_ONNX_TEST,onnx_fc,dv/onnx/check_fc.py --cases dv/tests/cases/fc_shapes.json \
	--directed dv/tests/cases/fc_directed.json))
