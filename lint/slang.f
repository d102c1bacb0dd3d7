// slang options for every lint build; each waiver needs a reason above it
