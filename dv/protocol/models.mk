# Protocol models checked by make model
# Each page-model run adds one feature to the base sizes so that it stays within the time limit.
MODELS += dv/protocol/ak_pages.m
MODELS += dv/protocol/ak_pages.m:ACCEPTS=2,QUEUE=1
MODELS += dv/protocol/ak_pages.m:ACCEPTS=1,QUEUE=1,UPSETS=1
MODELS += dv/protocol/ak_pages.m:ACCEPTS=1,QUEUE=1,RESYNCS=1
MODELS += dv/protocol/ak_wrpipe.m
