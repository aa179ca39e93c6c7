[tasks]
stream_bind
stream_request
stream_admit
stream_progress
stream_cover

[options]
# Take the time limit that make gives
--pycode-begin--
import os
if "HNL_FORMAL_TIMEOUT" in os.environ:
    output("timeout " + os.environ["HNL_FORMAL_TIMEOUT"])
--pycode-end--
stream_bind: mode prove
stream_bind: depth 2
stream_request: mode prove
stream_request: depth 2
stream_admit: mode prove
stream_admit: depth 2
stream_progress: mode prove
stream_progress: depth 26
stream_cover: mode cover
stream_cover: depth 30

[engines]
stream_bind: smtbmc bitwuzla
stream_request: smtbmc bitwuzla
stream_admit: smtbmc bitwuzla
stream_progress: smtbmc bitwuzla
stream_cover: smtbmc yices

[script]
stream_bind: read_slang -D HNL_FV_STREAM_BIND -f stream.f hnl_stream_props.sv hnl_fv_stream.sv --top hnl_fv_stream
stream_request: read_slang -D HNL_FV_STREAM_REQUEST -f stream.f hnl_stream_props.sv hnl_fv_stream.sv --top hnl_fv_stream
stream_admit: read_slang -D HNL_FV_STREAM_ADMIT -f stream.f hnl_stream_props.sv hnl_fv_stream.sv --top hnl_fv_stream
stream_progress: read_slang -D HNL_FV_STREAM_PROGRESS -f stream.f hnl_stream_props.sv hnl_fv_stream.sv --top hnl_fv_stream
stream_cover: read_slang -D HNL_FV_STREAM_COVER -f stream.f hnl_stream_props.sv hnl_fv_stream.sv --top hnl_fv_stream
prep -top hnl_fv_stream

[files]
# Take the stripped RTL list from the proof folder that make gives
--pycode-begin--
import os
output(os.path.join(os.environ.get("HNL_FORMAL_DIR", "../build/formal"), "stream.f"))
--pycode-end--
hnl_stream_props.sv
hnl_fv_stream.sv
