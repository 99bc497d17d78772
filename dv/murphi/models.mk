MODELS += dv/murphi/lve_protocol.m dv/murphi/lve_pipeline.m

# A model with variants runs once per variant, a model without runs as written.
# The protocol model with US traffic and zeroize together, and with liveness
# on every variant, runs past five minutes, so each variant leaves part out.
MODEL_VARIANTS += lve_protocol:NO_US_TRAFFIC,NO_ZEROIZE,CHECK_LIVENESS
MODEL_VARIANTS += lve_protocol:SMALL_FRAMES,NO_ZEROIZE
MODEL_VARIANTS += lve_protocol:SMALL_FRAMES,NO_US_TRAFFIC
MODEL_VARIANTS += lve_pipeline:
MODEL_VARIANTS += lve_pipeline:IN_FLIGHT=2,CLS_COMMANDS,ZEROIZE
