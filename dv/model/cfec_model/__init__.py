from .code import LINK_DL, LINK_UL, code_params, construct
from .encoder import codeword_llrs, encode
from .job import Job, Registers, Result, TailEntry, decode_job
