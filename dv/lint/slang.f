--error-limit=0
-Wextra
// zf_bufctl sizes its flip storage by a constant function that scans every
// window of a slot, which takes more steps than the default allows.
--max-constexpr-steps=20000000
