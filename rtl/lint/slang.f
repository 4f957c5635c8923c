// No slang warning is waived.
