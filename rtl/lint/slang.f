// Width casts stay explicit in every parameterization, and at some lane
// counts a cast is already of the target width.
-Wno-useless-cast
// Table and decode cases are unique and keep a default arm, so an unknown
// selector in simulation gives a defined value instead of a latch.
-Wno-case-redundant-default
