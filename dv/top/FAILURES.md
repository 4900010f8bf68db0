# Model and RTL disagreements

Each row is a short case where the block's records differ from the reference
model, with the stimulus, the expected value from the model and what the block
wrote. The specification decides which side is fixed.

| test | stimulus | expected (model) | got (block) | status |
|---|---|---|---|---|

No disagreement has been found by `model_codes`, `main_path`, `isolation`,
`reconfig`, `commit_epoch` and `ring_errors` on seed 1. Each compared every
prompt record and measurement entry it read (for example 54 prompt records and
1,344 entries in `main_path`), and a deliberate change of the model's carrier
wipeoff sign, applied to a copy of the model, made `main_path` report 216
mismatches.
